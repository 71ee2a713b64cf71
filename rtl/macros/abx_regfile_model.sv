module abx_regfile_model #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 rclk,
    input  logic                 ren_in,
    input  logic [AddrWidth-1:0] raddr_in,
    output logic [    Width-1:0] rdata_out,
    input  logic                 wclk,
    input  logic                 wen_in,
    input  logic [AddrWidth-1:0] waddr_in,
    input  logic [    Width-1:0] wdata_in,
    input  logic [    Width-1:0] wmask_in
);

  logic [Width-1:0] mem[Depth];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // the output is defined only in the cycle after a read
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
