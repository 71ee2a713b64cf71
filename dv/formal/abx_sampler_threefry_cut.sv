// stands in for abx_sampler_threefry in the generator proof: the block goes
// through one register and the words are left undriven, so that the script
// makes them free in every cycle
module abx_sampler_threefry
  import abx_pkg::*;
  import abx_sampler_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumJobs-1:0][63:0] seed_i,

    input logic               in_valid_i,
    input block_t             in_block_i,
    input logic   [1:0][31:0] in_counter_i,

    output logic               out_valid_o,
    output block_t             out_block_o,
    output logic   [1:0][31:0] out_word_o
);

  logic [1:0][31:0] word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      out_block_o <= in_block_i;
    end
  end

  assign out_word_o = word;

endmodule
