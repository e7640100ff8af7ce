// Register pipeline of DEPTH stages for a wire that spans the floorplan.

`include "nd_assert.svh"

module nd_pipe #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  if (DEPTH == 0) begin : gen_wire
    assign q_o = d_i;
  end else begin : gen_stages
    logic [DEPTH-1:0][WIDTH-1:0] stage_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_q <= {DEPTH{RESET_VALUE}};
      end else begin
        stage_q[0] <= d_i;
        for (int unsigned stage = 1; stage < DEPTH; stage++) begin
          stage_q[stage] <= stage_q[stage-1];
        end
      end
    end

    assign q_o = stage_q[DEPTH-1];
  end

  `ND_ASSERT_KNOWN(output_known_a, q_o, clk_i, rst_ni)

endmodule
