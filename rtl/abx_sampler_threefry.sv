`include "abx_assert.svh"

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

  localparam int unsigned Rotation[8] = '{13, 15, 26, 6, 17, 29, 16, 24};

  function automatic logic [31:0] rotl(input logic [31:0] value, input int unsigned amount);
    return (value << amount) | (value >> (32 - amount));
  endfunction

  function automatic logic [31:0] key_word(input logic [63:0] seed, input int unsigned index);
    unique case (index)
      0: return seed[31:0];
      1: return seed[63:32];
      default: return KeyParity ^ seed[31:0] ^ seed[63:32];
    endcase
  endfunction

  localparam int unsigned Injections = 5;

  // a job's seed is loaded at dispatch, long before its first block, so the
  // key words can be formed a cycle ahead
  logic [NumJobs-1:0][2:0][31:0] key_q;
  logic [NumJobs-1:0][Injections:1][31:0] key_step_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < NumJobs; j++) begin
      for (int k = 0; k < 3; k++) begin
        key_q[j][k] <= key_word(seed_i[j], k);
      end
      for (int i = 1; i <= Injections; i++) begin
        key_step_q[j][i] <= key_word(seed_i[j], (i + 1) % 3) + 32'(i);
      end
    end
  end

  logic [ThreefryStages:0] valid;
  block_t [ThreefryStages:0] block;
  logic [ThreefryStages:0][1:0][31:0] word;

  assign valid[0] = in_valid_i;
  assign block[0] = in_block_i;
  assign word[0]  = in_counter_i;

  // one round per stage
  for (genvar s = 0; s < ThreefryStages; s++) begin : g_stage
    logic [1:0][31:0] next;

    if (s == 0) begin : g_start
      assign next[0] = word[s][0] + key_q[block[s].tag][0];
      assign next[1] = word[s][1] + key_q[block[s].tag][1];
    end else if ((s - 1) % 5 < 4) begin : g_round
      localparam int unsigned Round = 4 * ((s - 1) / 5) + (s - 1) % 5;

      assign next[0] = word[s][0] + word[s][1];
      assign next[1] = rotl(word[s][1], Rotation[Round%8]) ^ next[0];
    end else begin : g_inject
      localparam int unsigned Inject = (s - 1) / 5 + 1;

      // injection words a stage ahead
      logic [1:0][31:0] inject_q;

      always_ff @(posedge clk_i) begin
        if (valid[s-1]) begin
          inject_q[0] <= key_q[block[s-1].tag][Inject%3];
          inject_q[1] <= key_step_q[block[s-1].tag][Inject];
        end
      end

      assign next[0] = word[s][0] + inject_q[0];
      assign next[1] = word[s][1] + inject_q[1];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid[s+1] <= 1'b0;
      end else begin
        valid[s+1] <= valid[s];
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid[s]) begin
        block[s+1] <= block[s];
        word[s+1]  <= next;
      end
    end
  end

  assign out_valid_o = valid[ThreefryStages];
  assign out_block_o = block[ThreefryStages];
  assign out_word_o  = word[ThreefryStages];

  `ABX_ASSERT_KNOWN(InValidKnown, in_valid_i)
  `ABX_ASSERT_IMPLIES(InBlockKnown, in_valid_i, !$isunknown({in_block_i, in_counter_i}))
  `ABX_ASSERT_IMPLIES(
      KeyOfSeed, in_valid_i,
      key_q[in_block_i.tag][0] == seed_i[in_block_i.tag][31:0] && key_q[in_block_i.tag][1] == seed_i[in_block_i.tag][63:32])

endmodule
