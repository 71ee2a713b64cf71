`include "abx_assert.svh"

module abx_ram_1p
  import abx_ram_pkg::*;
#(
    parameter  int unsigned Depth     = 64,
    parameter  int unsigned Width     = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 en_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  if (Depth * Width <= FlopMaxBits) begin : g_flops

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    // a write also reads the old word, as the macros do
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end
        // an address past the end reads 0 in simulation and in the netlist alike
        rdata_q <= (32'(addr_i) < Depth) ? mem_q[addr_i] : '0;
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    localparam ram_tiling_t Tiling = tiling(RamOnePort, Depth, Width);
    localparam int unsigned MacroAddrWidth = $clog2(Tiling.macro_depth);
    localparam int unsigned MacroWidth = Tiling.macro_width;
    localparam int unsigned Rows = Tiling.rows;
    localparam int unsigned PaddedWidth = Tiling.columns * MacroWidth;

    logic [MacroAddrWidth-1:0] addr;
    logic [PaddedWidth-1:0] wdata;
    logic [Rows-1:0] row_en;
    logic [PaddedWidth-1:0] rdata_row[Rows];
    logic [PaddedWidth-1:0] rdata;

    assign addr  = MacroAddrWidth'(addr_i);
    assign wdata = PaddedWidth'(wdata_i);

    // row select from the upper address bits
    if (Rows > 1) begin : g_rows
      localparam int unsigned RowWidth = AddrWidth - MacroAddrWidth;

      logic [RowWidth-1:0] row;
      logic [RowWidth-1:0] row_q;

      assign row = addr_i[AddrWidth-1:MacroAddrWidth];

      for (genvar r = 0; r < Rows; r++) begin : g_select
        assign row_en[r] = en_i && (row == RowWidth'(r));
      end

      always_ff @(posedge clk_i) begin
        if (en_i) begin
          row_q <= row;
        end
      end

      assign rdata = (32'(row_q) < Rows) ? rdata_row[row_q] : '0;
    end else begin : g_one_row
      assign row_en = en_i;
      assign rdata  = rdata_row[0];
    end

    // macro tiles
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Tiling.columns; c++) begin : g_column
        logic [MacroWidth-1:0] wdata_tile;
        logic [MacroWidth-1:0] rdata_tile;

        assign wdata_tile = wdata[c*MacroWidth+:MacroWidth];
        assign rdata_row[r][c*MacroWidth+:MacroWidth] = rdata_tile;

        if (Tiling.shape == 0) begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk   (clk_i),
              .ce_in (row_en[r]),
              .we_in (we_i),
              .addr_in(addr),
              .wd_in (wdata_tile),
              .rd_out(rdata_tile)
          );
        end else if (Tiling.shape == 1) begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk   (clk_i),
              .ce_in (row_en[r]),
              .we_in (we_i),
              .addr_in(addr),
              .wd_in (wdata_tile),
              .rd_out(rdata_tile)
          );
        end else if (Tiling.shape == 2) begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk   (clk_i),
              .ce_in (row_en[r]),
              .we_in (we_i),
              .addr_in(addr),
              .wd_in (wdata_tile),
              .rd_out(rdata_tile)
          );
        end else if (Tiling.shape == 3) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk   (clk_i),
              .ce_in (row_en[r]),
              .we_in (we_i),
              .addr_in(addr),
              .wd_in (wdata_tile),
              .rd_out(rdata_tile)
          );
        end else if (Tiling.shape == 4) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk   (clk_i),
              .ce_in (row_en[r]),
              .we_in (we_i),
              .addr_in(addr),
              .wd_in (wdata_tile),
              .rd_out(rdata_tile)
          );
        end else if (Tiling.shape == 5) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk   (clk_i),
              .ce_in (row_en[r]),
              .we_in (we_i),
              .addr_in(addr),
              .wd_in (wdata_tile),
              .rd_out(rdata_tile)
          );
        end else if (Tiling.shape == 6) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk   (clk_i),
              .ce_in (row_en[r]),
              .we_in (we_i),
              .addr_in(addr),
              .wd_in (wdata_tile),
              .rd_out(rdata_tile)
          );
        end else if (Tiling.shape == 7) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk   (clk_i),
              .ce_in (row_en[r]),
              .we_in (we_i),
              .addr_in(addr),
              .wd_in (wdata_tile),
              .rd_out(rdata_tile)
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk   (clk_i),
              .ce_in (row_en[r]),
              .we_in (we_i),
              .addr_in(addr),
              .wd_in (wdata_tile),
              .rd_out(rdata_tile)
          );
        end
      end
    end

    assign rdata_o = rdata[Width-1:0];

    if (PaddedWidth > Width) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^rdata[PaddedWidth-1:Width];
    end

  end

  if (2 ** AddrWidth != Depth) begin : g_range_checks
    `ABX_ASSERT_NORESET(AccessInRange, !(en_i === 1'b1) || 32'(addr_i) < Depth)
  end
  `ABX_ASSERT_NORESET(AddressKnown, !(en_i === 1'b1) || !$isunknown(addr_i))
  `ABX_ASSERT_NORESET(WriteEnableKnown, !(en_i === 1'b1) || !$isunknown(we_i))

endmodule
