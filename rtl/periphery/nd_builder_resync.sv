// Column resync requests of the event builder.
// A column is marked for resync when its enable changes or when it has owed a
// late done marker past the bound, and the marked columns are requested one at
// a time, lowest first. A marked or requested column is blocked: the builder
// neither passes it nor pops it, so the tag it expects from the column cannot
// move between the request and the ack. The restart tag goes out as a sequence
// number, the tag with lap bits that we count here, so the broadcast can tell
// how many tags from it have closed. After the ack the column stays blocked
// until its flush marker has come down the link and emptied its buffer, and
// only then is the resync applied.

`include "nd_assert.svh"

module nd_builder_resync
  import nd_pkg::*;
#(
    parameter int unsigned NUM_COLUMNS = 50
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [NUM_COLUMNS-1:0] column_enable_i,
    input  logic [NUM_COLUMNS-1:0] bound_hit_i,
    output logic [NUM_COLUMNS-1:0] enable_o,
    output logic [NUM_COLUMNS-1:0] blocked_o,

    // Builder position, for the restart tag
    input logic [    TagWidth-1:0] build_tag_i,
    input logic                    scanning_i,
    input logic [CoreColWidth-1:0] scan_column_i,
    input logic                    finishing_i,

    output logic                    resync_req_o,
    output logic [CoreColWidth-1:0] resync_column_o,
    output logic [ TagSeqWidth-1:0] resync_tag_o,
    input  logic                    resync_ack_i,
    input  logic [ NUM_COLUMNS-1:0] flushed_i,

    output logic                    apply_o,
    output logic [CoreColWidth-1:0] apply_column_o,
    output logic                    resync_o
);

  logic [NUM_COLUMNS-1:0] enable_q;
  logic [NUM_COLUMNS-1:0] marked_d, marked_q;
  logic [NUM_COLUMNS-1:0] chosen;
  logic [CoreColWidth-1:0] chosen_column;
  logic [NUM_COLUMNS-1:0] requested;
  logic [NUM_COLUMNS-1:0] pickable;
  logic [NUM_COLUMNS-1:0] waiting_d, waiting_q;
  logic [NUM_COLUMNS-1:0] arrived_d, arrived_q;
  logic [NUM_COLUMNS-1:0] applicable;
  logic [NUM_COLUMNS-1:0] applied;
  logic [CoreColWidth-1:0] applied_column;
  logic pick;
  logic passed;
  logic request_d, request_q;
  logic [CoreColWidth-1:0] column_d, column_q;
  logic [TagSeqWidth-1:0] tag_d, tag_q;
  logic resync_q;
  logic [TagSeqWidth-1:0] build_seq;
  logic [TagSeqWidth-1:0] build_seq_q;
  logic [TagWidth-1:0] build_step;

  // Build sequence: the builder's tag steps by one, and we carry its laps
  assign build_step = build_tag_i - build_seq_q[TagWidth-1:0];
  assign build_seq  = build_seq_q + TagSeqWidth'(build_step);

  // Lowest marked column
  // A column marked again while its marker is on the way waits for the apply,
  // so that each marker meets the resync that sent it.
  assign pickable = marked_q & ~waiting_q;

  always_comb begin
    logic seen;
    seen = 1'b0;
    chosen_column = '0;
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      chosen[column] = pickable[column] && !seen;
      seen = seen || pickable[column];
      if (chosen[column]) begin
        chosen_column = CoreColWidth'(column);
      end
    end
  end

  assign pick   = !request_q && (pickable != '0);

  // Restart tag: the builder has passed the column for build_tag_i or not
  assign passed = scanning_i ? (chosen_column < scan_column_i) : finishing_i;

  always_comb begin
    request_d = request_q;
    column_d  = column_q;
    tag_d     = tag_q;
    if (pick) begin
      request_d = 1'b1;
      column_d  = chosen_column;
      tag_d     = build_seq + TagSeqWidth'(passed);
    end else if (resync_ack_i) begin
      request_d = 1'b0;
    end
  end

  for (genvar column = 0; column < NUM_COLUMNS; column++) begin : gen_requested
    assign requested[column] = request_q && (column_q == CoreColWidth'(column));
  end

  // Flush markers
  // A marker may arrive before the ack, so arrivals are kept for requested
  // columns too. One resync is applied a cycle, lowest column first.
  assign applicable = waiting_q & (arrived_q | flushed_i);

  always_comb begin
    logic seen;
    seen = 1'b0;
    applied_column = '0;
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      applied[column] = applicable[column] && !seen;
      seen = seen || applicable[column];
      if (applied[column]) begin
        applied_column = CoreColWidth'(column);
      end
    end
  end

  assign waiting_d = (waiting_q & ~applied) | ((request_q && resync_ack_i) ? requested : '0);
  assign arrived_d = (arrived_q | (flushed_i & (waiting_q | requested))) & ~applied;

  // A second change while requested or waiting marks the column again
  assign marked_d = (marked_q & ~(pick ? chosen : '0)) | (column_enable_i ^ enable_q)
      | (bound_hit_i & ~marked_q & ~requested & ~waiting_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= '1;
      marked_q <= '0;
      request_q <= 1'b0;
      waiting_q <= '0;
      arrived_q <= '0;
      column_q <= '0;
      tag_q <= '0;
      resync_q <= 1'b0;
      build_seq_q <= '0;
    end else begin
      enable_q <= column_enable_i;
      marked_q <= marked_d;
      request_q <= request_d;
      waiting_q <= waiting_d;
      arrived_q <= arrived_d;
      column_q <= column_d;
      tag_q <= tag_d;
      resync_q <= apply_o;
      build_seq_q <= build_seq;
    end
  end

  assign enable_o = enable_q;
  assign blocked_o = marked_q | requested | waiting_q;
  assign resync_req_o = request_q;
  assign resync_column_o = column_q;
  assign resync_tag_o = tag_q;
  assign apply_o = (applicable != '0);
  assign apply_column_o = applied_column;
  assign resync_o = resync_q;

  // Assertions
  `ND_ASSERT(ack_only_when_requested_a, resync_ack_i |-> request_q, clk_i, rst_ni)
  `ND_ASSERT(request_stable_a, (request_q && !resync_ack_i) |=> (request_q && $stable(column_q)
                               && $stable(tag_q)), clk_i, rst_ni)
  `ND_ASSERT(build_tag_steps_a, build_step <= TagWidth'(1), clk_i, rst_ni)
  `ND_ASSERT(column_in_range_a, request_q |-> (column_q < CoreColWidth'(NUM_COLUMNS)), clk_i,
             rst_ni)
  `ND_ASSERT(marker_only_when_owed_a, (flushed_i & ~(waiting_q | requested)) == '0, clk_i, rst_ni)
  `ND_ASSERT(one_marker_owed_a, (arrived_q & ~(waiting_q | requested)) == '0, clk_i, rst_ni)
  `ND_ASSERT(no_request_while_waiting_a, (requested & waiting_q) == '0, clk_i, rst_ni)
  `ND_ASSERT(no_second_marker_a, (flushed_i & arrived_q) == '0, clk_i, rst_ni)
  `ND_COVER(marker_before_ack_c, (flushed_i & requested) != '0, clk_i, rst_ni)

endmodule
