// stands in for abx_sampler_gen in the pick path proof. its block output is
// a register loaded from undriven wires, which the script makes free in
// every cycle, and the harness constrains it to the generator's rules. the
// register is needed because a reference into the design reaches only a
// driven net.
module abx_sampler_gen
  import abx_pkg::*;
  import abx_sampler_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input job_ctx_t [NumJobs-1:0] job_ctx_i,
    input logic     [NumJobs-1:0] job_abort_i,

    input  logic       item_valid_i,
    output logic       item_ready_o,
    input  slot_item_t item_i,

    output logic       pair_valid_o,
    input  logic       pair_ready_i,
    output pick_pair_t pair_o,

    output logic [1:0] picks_o,
    output logic [1:0] replaced_o
);

  logic free_valid;
  pick_pair_t free_pair;

  always_ff @(posedge clk_i) begin
    pair_valid_o <= free_valid;
    pair_o <= free_pair;
  end

  assign item_ready_o = 1'b0;
  assign picks_o = '0;
  assign replaced_o = '0;

endmodule
