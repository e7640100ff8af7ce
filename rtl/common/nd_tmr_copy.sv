// One copy of a triplicated register, kept as its own instance.

`include "nd_assert.svh"

(* keep_hierarchy = "yes", dont_touch = "true" *)
module nd_tmr_copy #(
    parameter int unsigned WIDTH = 8,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  logic [WIDTH-1:0] value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= RESET_VALUE;
    end else begin
      value_q <= d_i;
    end
  end

  assign q_o = value_q;

  `ND_ASSERT_KNOWN(value_known_a, value_q, clk_i, rst_ni)

endmodule
