module abx_tb_hold_check #(
    parameter int unsigned Width = 1,
    parameter string Channel = ""
) (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic ready,
    input logic [Width-1:0] payload,
    output logic broken
);

  logic stalled_q;
  logic [Width-1:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
      held_q <= '0;
    end else begin
      stalled_q <= valid && !ready;
      held_q <= payload;
    end
  end

  // the flag survives resets, so that the testbench can read it at the end of a test
  initial broken = 1'b0;

  // the check waits for the first reset, because stalled_q begins random and a random
  // start can show a clock edge at time zero
  logic armed;
  initial armed = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed <= 1'b1;
  end

  always @(posedge clk) begin
    if (armed && rst_n && stalled_q && (valid !== 1'b1 || payload !== held_q)) begin
      broken <= 1'b1;
      $error("%s: transfer %s while stalled at %0t", Channel,
             valid === 1'b1 ? "changed its payload" : "withdrawn", $time);
    end
  end

endmodule
