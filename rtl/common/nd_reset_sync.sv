// Reset synchronizer, asserted asynchronously and released on the second clock edge.

`include "nd_assert.svh"

module nd_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    output logic copy_no
);

  logic first_q;
  logic second_q;
  logic copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q  <= 1'b0;
      second_q <= 1'b0;
      copy_q   <= 1'b0;
    end else begin
      first_q  <= 1'b1;
      second_q <= first_q;
      copy_q   <= first_q;
    end
  end

  // The copy of the last stage is released on the same edge, for outputs that
  // must not hang on the reset tree
  assign rst_no  = second_q;
  assign copy_no = copy_q;

  `ND_ASSERT(held_after_release_a, $rose(rst_ni) |-> !rst_no, clk_i, 1'b1)
  `ND_ASSERT_KNOWN(output_known_a, rst_no, clk_i, rst_ni)

endmodule
