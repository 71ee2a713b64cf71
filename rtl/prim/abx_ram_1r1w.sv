`include "abx_assert.svh"

module abx_ram_1r1w
  import abx_ram_pkg::*;
#(
    parameter  int unsigned Depth     = 64,
    parameter  int unsigned Width     = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 wr_en_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    Width-1:0] wr_data_i,
    input  logic                 rd_en_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rd_data_o
);

  if (Depth * Width <= FlopMaxBits) begin : g_flops

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        // an address past the end reads 0 in simulation and in the netlist alike
        rd_data_q <= (32'(rd_addr_i) < Depth) ? mem_q[rd_addr_i] : '0;
      end
    end

    assign rd_data_o = rd_data_q;

  end else begin : g_macros

    localparam ram_tiling_t Tiling = tiling(RamReadWrite, Depth, Width);
    localparam int unsigned MacroAddrWidth = $clog2(Tiling.macro_depth);
    localparam int unsigned MacroWidth = Tiling.macro_width;
    localparam int unsigned Rows = Tiling.rows;
    localparam int unsigned PaddedWidth = Tiling.columns * MacroWidth;

    logic [MacroAddrWidth-1:0] wr_addr;
    logic [MacroAddrWidth-1:0] rd_addr;
    logic [PaddedWidth-1:0] wr_data;
    logic [Rows-1:0] row_wr_en;
    logic [Rows-1:0] row_rd_en;
    logic [PaddedWidth-1:0] rd_data_row[Rows];
    logic [PaddedWidth-1:0] rd_data;

    assign wr_addr = MacroAddrWidth'(wr_addr_i);
    assign rd_addr = MacroAddrWidth'(rd_addr_i);
    assign wr_data = PaddedWidth'(wr_data_i);

    // row select from the upper address bits
    if (Rows > 1) begin : g_rows
      localparam int unsigned RowWidth = AddrWidth - MacroAddrWidth;

      logic [RowWidth-1:0] wr_row;
      logic [RowWidth-1:0] rd_row;
      logic [RowWidth-1:0] rd_row_q;

      assign wr_row = wr_addr_i[AddrWidth-1:MacroAddrWidth];
      assign rd_row = rd_addr_i[AddrWidth-1:MacroAddrWidth];

      for (genvar r = 0; r < Rows; r++) begin : g_select
        assign row_wr_en[r] = wr_en_i && (wr_row == RowWidth'(r));
        assign row_rd_en[r] = rd_en_i && (rd_row == RowWidth'(r));
      end

      always_ff @(posedge clk_i) begin
        if (rd_en_i) begin
          rd_row_q <= rd_row;
        end
      end

      assign rd_data = (32'(rd_row_q) < Rows) ? rd_data_row[rd_row_q] : '0;
    end else begin : g_one_row
      assign row_wr_en = wr_en_i;
      assign row_rd_en = rd_en_i;
      assign rd_data   = rd_data_row[0];
    end

    // macro tiles
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Tiling.columns; c++) begin : g_column
        logic [MacroWidth-1:0] wr_data_tile;
        logic [MacroWidth-1:0] rd_data_tile;

        assign wr_data_tile = wr_data[c*MacroWidth+:MacroWidth];
        assign rd_data_row[r][c*MacroWidth+:MacroWidth] = rd_data_tile;

        if (Tiling.shape == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_rd_en[r]),
              .raddr_in (rd_addr),
              .rdata_out(rd_data_tile),
              .wclk     (clk_i),
              .wen_in   (row_wr_en[r]),
              .waddr_in (wr_addr),
              .wdata_in (wr_data_tile),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else if (Tiling.shape == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_rd_en[r]),
              .raddr_in (rd_addr),
              .rdata_out(rd_data_tile),
              .wclk     (clk_i),
              .wen_in   (row_wr_en[r]),
              .waddr_in (wr_addr),
              .wdata_in (wr_data_tile),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_rd_en[r]),
              .raddr_in (rd_addr),
              .rdata_out(rd_data_tile),
              .wclk     (clk_i),
              .wen_in   (row_wr_en[r]),
              .waddr_in (wr_addr),
              .wdata_in (wr_data_tile),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end
      end
    end

    assign rd_data_o = rd_data[Width-1:0];

    if (PaddedWidth > Width) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^rd_data[PaddedWidth-1:Width];
    end

  end

  if (2 ** AddrWidth != Depth) begin : g_range_checks
    `ABX_ASSERT_NORESET(WriteInRange, !(wr_en_i === 1'b1) || 32'(wr_addr_i) < Depth)
    `ABX_ASSERT_NORESET(ReadInRange, !(rd_en_i === 1'b1) || 32'(rd_addr_i) < Depth)
  end
  `ABX_ASSERT_NORESET(WriteAddressKnown, !(wr_en_i === 1'b1) || !$isunknown(wr_addr_i))
  `ABX_ASSERT_NORESET(ReadAddressKnown, !(rd_en_i === 1'b1) || !$isunknown(rd_addr_i))

endmodule
