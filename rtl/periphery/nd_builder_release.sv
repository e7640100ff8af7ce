// Release of trigger table entries by the event builder.
// An entry is released once its event has been handed to the encoder and no
// column still owes a late done marker for it. We keep, for every tag, the
// number of columns that timed out on it and have not yet delivered or been
// resynced, and release finished tags with a zero count, one per cycle.

`include "nd_assert.svh"

module nd_builder_release
  import nd_pkg::*;
#(
    parameter  int unsigned NUM_COLUMNS = 50,
    localparam int unsigned SkipWidth   = TagWidth + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                timeout_i,
    input logic [TagWidth-1:0] timeout_tag_i,
    input logic                late_done_i,
    input logic [TagWidth-1:0] late_done_tag_i,

    input logic                 apply_i,
    input logic [ TagWidth-1:0] apply_first_tag_i,
    input logic [SkipWidth-1:0] apply_count_i,

    input  logic                event_done_i,
    input  logic [TagWidth-1:0] event_done_tag_i,
    output logic [ NumTags-1:0] finished_o,

    output logic                release_o,
    output logic [TagWidth-1:0] release_tag_o
);

  localparam int unsigned HeldWidth = $clog2(NUM_COLUMNS + 1);

  logic [NumTags-1:0][HeldWidth-1:0] held_d, held_q;
  logic [NumTags-1:0] finished_d, finished_q;
  logic [ NumTags-1:0] ready;
  logic [ NumTags-1:0] chosen;
  logic [TagWidth-1:0] chosen_tag;
  logic release_d, release_q;
  logic [TagWidth-1:0] release_tag_q;

  // Held counts
  always_comb begin
    for (int tag = 0; tag < int'(NumTags); tag++) begin
      logic held_up;
      logic late_down;
      logic apply_down;
      logic [TagWidth-1:0] offset;
      offset = TagWidth'(tag) - apply_first_tag_i;
      held_up = timeout_i && (timeout_tag_i == TagWidth'(tag));
      late_down = late_done_i && (late_done_tag_i == TagWidth'(tag));
      apply_down = apply_i && (SkipWidth'(offset) < apply_count_i);
      held_d[tag] = held_q[tag] + HeldWidth'(held_up) - HeldWidth'(late_down)
          - HeldWidth'(apply_down);
    end
  end

  // Release, lowest ready tag first
  for (genvar tag = 0; tag < NumTags; tag++) begin : gen_ready
    assign ready[tag] = finished_q[tag] && (held_q[tag] == '0);
  end

  always_comb begin
    logic seen;
    seen = 1'b0;
    chosen_tag = '0;
    for (int tag = 0; tag < int'(NumTags); tag++) begin
      chosen[tag] = ready[tag] && !seen;
      seen = seen || ready[tag];
      if (chosen[tag]) begin
        chosen_tag = TagWidth'(tag);
      end
    end
  end

  assign release_d = |ready;

  always_comb begin
    finished_d = finished_q & ~chosen;
    if (event_done_i) begin
      finished_d[event_done_tag_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      finished_q <= '0;
      release_q <= 1'b0;
      release_tag_q <= '0;
    end else begin
      held_q <= held_d;
      finished_q <= finished_d;
      release_q <= release_d;
      release_tag_q <= chosen_tag;
    end
  end

  assign finished_o = finished_q;
  assign release_o = release_q;
  assign release_tag_o = release_tag_q;

  // Assertions
  for (genvar tag = 0; tag < NumTags; tag++) begin : gen_held_check
    `ND_ASSERT(held_no_underflow_a, held_d[tag] <= held_q[tag] + 1'b1, clk_i, rst_ni)
    `ND_ASSERT(held_in_range_a, held_q[tag] <= HeldWidth'(NUM_COLUMNS), clk_i, rst_ni)
  end
  `ND_ASSERT(event_done_once_a, event_done_i |-> !finished_q[event_done_tag_i], clk_i, rst_ni)
  `ND_ASSERT(timeout_not_finished_a, timeout_i |-> !finished_q[timeout_tag_i], clk_i, rst_ni)

endmodule
