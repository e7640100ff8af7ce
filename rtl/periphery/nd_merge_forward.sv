// Forward FIFO of one merge input, with the cut frames owed between its payloads.
// A cut owed after the last payload pushed is carried by the next payload
// pushed, or offered alone once the FIFO has run empty. When the carrying
// payload reaches the head, its cut is offered on the cut's lane and moves to
// a per-lane count of cuts owed ahead of the head unless a take gets it in that
// cycle. Payloads leave in arrival order, and the head waits only for cuts
// owed on its own lane, so a cut owed on a held lane never stops a payload
// bound for another. A flush drops the payloads and adds every cut still owed
// to the counts.

`include "nd_assert.svh"

module nd_merge_forward
  import nd_pkg::*;
#(
    parameter int unsigned DEPTH = ForwardDepth,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       push_i,
    input  logic [   PayloadWidth-1:0] push_payload_i,
    input  logic [LaneSelectWidth-1:0] push_lane_i,
    output logic                       push_ready_o,
    input  logic                       stop_i,
    input  logic                       flush_i,
    output logic [     CountWidth-1:0] flushed_o,
    output logic                       forward_valid_o,
    output logic [   PayloadWidth-1:0] forward_payload_o,
    output logic [LaneSelectWidth-1:0] forward_lane_o,
    input  logic                       forward_pop_i,
    output logic [       NumLanes-1:0] cut_valid_o,
    input  logic [       NumLanes-1:0] cut_take_i
);

  // A lane can owe every cut carried by the FIFO, the tail cut and the cut of
  // the stream being stopped. The count saturates beyond that, which only
  // source_field toggling on a lane that is never pulled can reach, and which
  // drops cuts that no receiver has an open stream for.
  localparam int unsigned OwedWidth = CountWidth + 1;
  localparam logic [OwedWidth-1:0] OwedMax = '1;

  // The cut carried with a payload is owed on its own lane when cut_here is set
  typedef struct packed {
    logic cut_before;
    logic cut_here;
    logic [LaneSelectWidth-1:0] cut_lane;
    logic [LaneSelectWidth-1:0] lane;
    logic [PayloadWidth-1:0] payload;
  } entry_t;

  entry_t push_entry;
  entry_t head;
  logic head_valid;
  logic head_pop;
  logic [CountWidth-1:0] count;

  logic tail_cut_d, tail_cut_q;
  logic [LaneSelectWidth-1:0] tail_lane_d, tail_lane_q;
  logic [LaneSelectWidth-1:0] last_lane_q;
  logic head_cut_moved_d, head_cut_moved_q;
  logic [NumLanes-1:0][CountWidth-1:0] carried_d, carried_q;
  logic [NumLanes-1:0][OwedWidth-1:0] owed_d, owed_q;
  logic [NumLanes-1:0] owed_any_d, owed_any_q;
  logic head_cut_pending;
  logic tail_offer;
  logic [NumLanes-1:0] head_cut_on;
  logic [NumLanes-1:0] tail_on;
  logic [NumLanes-1:0] head_cut_taken;
  logic tail_cut_taken;

  // Offers
  // A take on a lane goes to the oldest cut owed there: a counted one, then
  // the head's, then the tail cut.
  assign head_cut_pending = head_valid && head.cut_before && !head_cut_moved_q;
  assign tail_offer = !head_valid && tail_cut_q;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      head_cut_on[lane] = head_cut_pending && (head.cut_lane == LaneSelectWidth'(lane));
      tail_on[lane] = tail_offer && (tail_lane_q == LaneSelectWidth'(lane));
    end
  end

  assign cut_valid_o = owed_any_q | head_cut_on | tail_on;
  assign head_cut_taken = cut_take_i & ~owed_any_q & head_cut_on;
  assign tail_cut_taken = ((cut_take_i & ~owed_any_q & tail_on) != '0);

  assign forward_valid_o = head_valid && !owed_any_q[head.lane]
      && !(head_cut_pending && head.cut_here) && !flush_i;
  assign forward_payload_o = head.payload;
  assign forward_lane_o = head.lane;
  assign head_pop = forward_pop_i && forward_valid_o;

  // Payload storage
  assign push_entry = '{
          cut_before: tail_cut_q && !tail_cut_taken,
          cut_here: tail_lane_q == push_lane_i,
          cut_lane: tail_lane_q,
          lane: push_lane_i,
          payload: push_payload_i
      };

  nd_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (push_i),
      .in_ready_o (push_ready_o),
      .in_data_i  (push_entry),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (count)
  );

  assign flushed_o = flush_i ? count : '0;

  // Cut after the last payload
  always_comb begin
    tail_cut_d  = tail_cut_q;
    tail_lane_d = tail_lane_q;
    if (tail_cut_taken || push_i || flush_i) begin
      tail_cut_d = 1'b0;
    end
    if (stop_i && !flush_i) begin
      tail_cut_d  = 1'b1;
      tail_lane_d = last_lane_q;
    end
  end

  // The head's cut leaves the entry in its first cycle at the head
  always_comb begin
    head_cut_moved_d = head_cut_moved_q;
    if (head_cut_pending) begin
      head_cut_moved_d = 1'b1;
    end
    if (head_pop || flush_i) begin
      head_cut_moved_d = 1'b0;
    end
  end

  // Cuts carried by the FIFO, per lane
  always_comb begin
    carried_d = carried_q;
    if (push_i && push_entry.cut_before) begin
      carried_d[tail_lane_q] = carried_d[tail_lane_q] + 1'b1;
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (head_cut_on[lane]) begin
        carried_d[lane] = carried_d[lane] - 1'b1;
      end
    end
    if (flush_i) begin
      carried_d = '0;
    end
  end

  // Cuts owed ahead of the head, per lane
  // The head's cut joins the count unless it is taken at once. A flush adds
  // every cut still owed: those carried by the FIFO, the tail cut and the cut
  // of a stream stopped in that cycle. The takes come from the lanes' ready
  // inputs late in the cycle, so both outcomes of each lane's take are worked
  // out beforehand and the take only selects one. Moving the head's cut
  // without waiting for its payload to leave keeps the pops off these counts.
  always_comb begin
    logic [OwedWidth:0] total;
    logic [OwedWidth-1:0] flushed_total;
    logic [OwedWidth-1:0] owed_up;
    logic [OwedWidth-1:0] owed_down;
    logic [OwedWidth-1:0] flushed_down;
    logic joins;
    logic leaves;
    for (int lane = 0; lane < NumLanes; lane++) begin
      total = (OwedWidth + 1)'(owed_q[lane]) + (OwedWidth + 1)'(carried_q[lane]);
      if (tail_cut_q && (tail_lane_q == LaneSelectWidth'(lane))) begin
        total = total + 1'b1;
      end
      if (stop_i && (last_lane_q == LaneSelectWidth'(lane))) begin
        total = total + 1'b1;
      end
      flushed_total = (total > (OwedWidth + 1)'(OwedMax)) ? OwedMax : total[OwedWidth-1:0];
      flushed_down = flushed_total - 1'b1;
      owed_up = (owed_q[lane] == OwedMax) ? OwedMax : owed_q[lane] + 1'b1;
      owed_down = owed_q[lane] - 1'b1;

      joins = head_cut_on[lane] && (owed_any_q[lane] || !cut_take_i[lane]);
      leaves = owed_any_q[lane] && cut_take_i[lane];

      if (flush_i) begin
        owed_d[lane] = cut_take_i[lane] ? flushed_down : flushed_total;
        owed_any_d[lane] = cut_take_i[lane] ? (flushed_down != '0) : (flushed_total != '0);
      end else if (joins && !leaves) begin
        owed_d[lane] = owed_up;
        owed_any_d[lane] = 1'b1;
      end else if (leaves && !joins) begin
        owed_d[lane] = owed_down;
        owed_any_d[lane] = (owed_down != '0);
      end else begin
        owed_d[lane] = owed_q[lane];
        owed_any_d[lane] = owed_any_q[lane];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_cut_q <= 1'b0;
      tail_lane_q <= '0;
      last_lane_q <= '0;
      head_cut_moved_q <= 1'b0;
      carried_q <= '0;
      owed_q <= '0;
      owed_any_q <= '0;
    end else begin
      tail_cut_q <= tail_cut_d;
      tail_lane_q <= tail_lane_d;
      head_cut_moved_q <= head_cut_moved_d;
      carried_q <= carried_d;
      owed_q <= owed_d;
      owed_any_q <= owed_any_d;
      if (push_i) begin
        last_lane_q <= push_lane_i;
      end
    end
  end

  // Assertions
  `ND_ASSERT(push_never_full_a, push_i |-> push_ready_o, clk_i, rst_ni)
  `ND_ASSERT(push_not_with_flush_a, !(push_i && (flush_i || stop_i)), clk_i, rst_ni)
  `ND_ASSERT(pop_only_offered_a, forward_pop_i |-> forward_valid_o, clk_i, rst_ni)
  `ND_ASSERT(take_only_offered_a, (cut_take_i & ~cut_valid_o) == '0, clk_i, rst_ni)
  `ND_ASSERT(count_in_range_a, count <= CountWidth'(DEPTH), clk_i, rst_ni)
  `ND_ASSERT(cut_only_before_new_stream_a,
             (head_valid && head.cut_before) |-> head.payload[NewStreamBit], clk_i, rst_ni)
  `ND_ASSERT(
      carried_in_fifo_a,
      (int'(carried_q[0]) + int'(carried_q[1]) + int'(carried_q[2]) + int'(carried_q[3])) <= int'(count),
      clk_i, rst_ni)
  `ND_ASSERT(
      owed_flags_a,
      owed_any_q == {(owed_q[3] != '0), (owed_q[2] != '0), (owed_q[1] != '0), (owed_q[0] != '0)},
      clk_i, rst_ni)
  `ND_ASSERT(head_waits_only_for_own_lane_a,
             (head_valid && !flush_i && !forward_valid_o) |-> cut_valid_o[head.lane], clk_i, rst_ni)
  `ND_ASSERT(no_cut_beside_payload_a, forward_valid_o |-> !cut_valid_o[forward_lane_o], clk_i,
             rst_ni)
  `ND_ASSERT(tail_only_when_empty_a, (tail_on != '0) |-> !head_valid, clk_i, rst_ni)
  `ND_ASSERT(forward_held_a,
             (forward_valid_o && !forward_pop_i) |=> (flush_i || (forward_valid_o && $stable
             ({forward_payload_o, forward_lane_o}))), clk_i, rst_ni)
  `ND_ASSERT_KNOWN(control_known_a, {push_i, stop_i, flush_i, forward_pop_i, cut_take_i}, clk_i,
                   rst_ni)

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane_assert
    `ND_ASSERT(cut_held_a,
               (cut_valid_o[lane] && !cut_take_i[lane] && !flush_i) |=> cut_valid_o[lane], clk_i,
               rst_ni)
  end

  `ND_COVER(full_c, !push_ready_o, clk_i, rst_ni)
  `ND_COVER(cut_ahead_of_payload_c, head_cut_pending && head.cut_here, clk_i, rst_ni)
  `ND_COVER(cut_alone_c, (tail_on & cut_take_i) != '0, clk_i, rst_ni)
  `ND_COVER(flush_held_c, flush_i && head_valid, clk_i, rst_ni)
  `ND_COVER(flush_carried_c, flush_i && (carried_q != '0), clk_i, rst_ni)
  `ND_COVER(owed_two_lanes_c, (cut_valid_o & (cut_valid_o - 1'b1)) != '0, clk_i, rst_ni)
  `ND_COVER(payload_passes_cut_c, head_pop && (cut_valid_o != '0), clk_i, rst_ni)
  `ND_COVER(head_cut_joins_owed_c, head_cut_pending && (head_cut_taken == '0), clk_i, rst_ni)
  `ND_COVER(cut_and_payload_together_c, head_pop && (cut_take_i != '0), clk_i, rst_ni)
  `ND_COVER(lane_change_waits_c,
            head_valid && (count > CountWidth'(1)) && push_i && (push_lane_i != head.lane), clk_i,
            rst_ni)

endmodule
