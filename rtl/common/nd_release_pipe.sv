// Reset release stages, each cleared by the stage before it.
// The release moves one register a cycle, while a reset reaches every stage at
// once through the chain of clears. The last stage is built COPIES times, one
// for each unit or hop that it releases.

`include "nd_assert.svh"

module nd_release_pipe #(
    parameter int unsigned DEPTH  = 1,
    parameter int unsigned COPIES = 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    output logic [COPIES-1:0] rst_no
);

  if (DEPTH == 0) begin : gen_wire
    assign rst_no = {COPIES{rst_ni}};
  end else begin : gen_stages
    // Stage 0 is the input
    logic [DEPTH-1:0] stage_q;

    assign stage_q[0] = rst_ni;

    for (genvar stage = 1; stage < DEPTH; stage++) begin : gen_stage
      always_ff @(posedge clk_i or negedge stage_q[stage-1]) begin
        if (!stage_q[stage-1]) begin
          stage_q[stage] <= 1'b0;
        end else begin
          stage_q[stage] <= 1'b1;
        end
      end
    end

    for (genvar copy = 0; copy < COPIES; copy++) begin : gen_copy
      always_ff @(posedge clk_i or negedge stage_q[DEPTH-1]) begin
        if (!stage_q[DEPTH-1]) begin
          rst_no[copy] <= 1'b0;
        end else begin
          rst_no[copy] <= 1'b1;
        end
      end
    end
  end

  `ND_ASSERT(held_in_reset_a, !rst_ni |-> (rst_no == '0), clk_i, 1'b1)
  `ND_ASSERT(copies_equal_a, (rst_no == '0) || (rst_no == '1), clk_i, 1'b1)

endmodule
