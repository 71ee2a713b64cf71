module abx_sram_model #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [    Width-1:0] wd_in,
    output logic [    Width-1:0] rd_out
);

  logic [Width-1:0] mem[Depth];

  // a write returns the old word, and the output is defined only in the
  // cycle after an enabled access
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
