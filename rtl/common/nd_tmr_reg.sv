// Triplicated register with majority voting and refresh.
// Three copies each sit in their own preserved instance so that synthesis and
// layout cannot merge them. Every cycle the voted value is written back to all
// three, which repairs a single upset within one cycle; a write loads all three
// copies and wins over the refresh. corrected_o pulses in each cycle in which
// the copies disagree.

`include "nd_assert.svh"

module nd_tmr_reg #(
    parameter int unsigned WIDTH = 8,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             write_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] q_o,
    output logic             corrected_o
);

  localparam int unsigned Copies = 3;

  logic [WIDTH-1:0] copy_q[Copies];
  logic [WIDTH-1:0] voted;
  logic [WIDTH-1:0] next_value;

  // Copies
  for (genvar index = 0; index < Copies; index++) begin : gen_copy
    nd_tmr_copy #(
        .WIDTH      (WIDTH),
        .RESET_VALUE(RESET_VALUE)
    ) u_copy (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (next_value),
        .q_o   (copy_q[index])
    );
  end

  // Majority vote
  assign voted = (copy_q[0] & copy_q[1]) | (copy_q[0] & copy_q[2]) | (copy_q[1] & copy_q[2]);

  // Refresh unless written
  assign next_value = write_i ? wdata_i : voted;

  assign q_o = voted;
  assign corrected_o = (copy_q[0] != copy_q[1]) || (copy_q[0] != copy_q[2]);

  // Assertions
  `ND_ASSERT_KNOWN(write_known_a, write_i, clk_i, rst_ni)
  // Both hold as long as no more than one copy is upset between two edges
  `ND_ASSERT(write_loads_a, write_i |=> (q_o == $past(wdata_i)), clk_i, rst_ni)
  `ND_ASSERT(refresh_holds_a, !write_i |=> (q_o == $past(q_o)), clk_i, rst_ni)
  `ND_COVER(corrected_c, corrected_o, clk_i, rst_ni)

endmodule
