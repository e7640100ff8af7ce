// Forward FIFO of one merge input, with the cut frames owed between its payloads.
// A cut owed after the last payload pushed is carried by the next payload
// pushed and offered just before it, or offered alone once the FIFO has run
// empty. Payloads and cuts are offered one at a time in arrival order, so a
// lane change never overtakes a payload still waiting for the old lane. A
// flush drops the payloads but keeps every cut owed, counted per lane and
// offered ahead of anything pushed later.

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
    output logic                       cut_valid_o,
    output logic [LaneSelectWidth-1:0] cut_lane_o,
    input  logic                       cut_take_i
);

  // A lane can owe every cut carried by the FIFO, the tail cut and the cut of
  // the stream being stopped. The count saturates beyond that, which only
  // source_field toggling on a lane that is never pulled can reach, and which
  // drops cuts that no receiver has an open stream for.
  localparam int unsigned SpillWidth = CountWidth + 1;
  localparam logic [SpillWidth-1:0] SpillMax = '1;

  typedef struct packed {
    logic cut_before;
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
  logic head_cut_sent_d, head_cut_sent_q;
  logic [NumLanes-1:0][CountWidth-1:0] carried_d, carried_q;
  logic [NumLanes-1:0][SpillWidth-1:0] spill_d, spill_q;
  logic [NumLanes-1:0] spill_owed;
  logic [LaneSelectWidth-1:0] spill_lane;
  logic spill_any;
  logic head_cut_pending;
  logic tail_offer;
  logic spill_taken;
  logic head_cut_taken;
  logic tail_cut_taken;

  // Offers
  always_comb begin
    spill_lane = '0;
    for (int lane = NumLanes - 1; lane >= 0; lane--) begin
      spill_owed[lane] = (spill_q[lane] != '0);
      if (spill_owed[lane]) begin
        spill_lane = LaneSelectWidth'(lane);
      end
    end
  end

  assign spill_any = (spill_owed != '0);
  assign head_cut_pending = head_valid && head.cut_before && !head_cut_sent_q;
  assign tail_offer = !head_valid && tail_cut_q;
  assign spill_taken = cut_take_i && spill_any;
  assign head_cut_taken = cut_take_i && !spill_any && head_cut_pending;
  assign tail_cut_taken = cut_take_i && !spill_any && tail_offer;

  assign cut_valid_o = spill_any || head_cut_pending || tail_offer;

  always_comb begin
    cut_lane_o = tail_lane_q;
    if (spill_any) begin
      cut_lane_o = spill_lane;
    end else if (head_cut_pending) begin
      cut_lane_o = head.cut_lane;
    end
  end

  assign forward_valid_o = head_valid && !spill_any && !head_cut_pending && !flush_i;
  assign forward_payload_o = head.payload;
  assign forward_lane_o = head.lane;
  assign head_pop = forward_pop_i && forward_valid_o;

  // Payload storage
  assign push_entry = '{
          cut_before: tail_cut_q && !tail_cut_taken,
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

  always_comb begin
    head_cut_sent_d = head_cut_sent_q;
    if (head_cut_taken) begin
      head_cut_sent_d = 1'b1;
    end
    if (head_pop || flush_i) begin
      head_cut_sent_d = 1'b0;
    end
  end

  // Cuts carried by the FIFO, per lane
  always_comb begin
    carried_d = carried_q;
    if (push_i && push_entry.cut_before) begin
      carried_d[tail_lane_q] = carried_d[tail_lane_q] + 1'b1;
    end
    if (head_cut_taken) begin
      carried_d[head.cut_lane] = carried_d[head.cut_lane] - 1'b1;
    end
    if (flush_i) begin
      carried_d = '0;
    end
  end

  // Cuts owed after a flush
  // A flush turns every cut still owed into a spilled one: those carried by
  // the FIFO, the tail cut and the cut of a stream stopped in that cycle.
  always_comb begin
    logic [SpillWidth:0] total;
    total   = '0;
    spill_d = spill_q;
    if (spill_taken) begin
      spill_d[spill_lane] = spill_q[spill_lane] - 1'b1;
    end
    if (flush_i) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        total = {1'b0, spill_d[lane]} + (SpillWidth + 1)'(carried_q[lane]);
        if (head_cut_taken && (head.cut_lane == LaneSelectWidth'(lane))) begin
          total = total - 1'b1;
        end
        if (tail_cut_q && !tail_cut_taken && (tail_lane_q == LaneSelectWidth'(lane))) begin
          total = total + 1'b1;
        end
        if (stop_i && (last_lane_q == LaneSelectWidth'(lane))) begin
          total = total + 1'b1;
        end
        spill_d[lane] = (total > (SpillWidth + 1)'(SpillMax)) ? SpillMax : total[SpillWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_cut_q <= 1'b0;
      tail_lane_q <= '0;
      last_lane_q <= '0;
      head_cut_sent_q <= 1'b0;
      carried_q <= '0;
      spill_q <= '0;
    end else begin
      tail_cut_q <= tail_cut_d;
      tail_lane_q <= tail_lane_d;
      head_cut_sent_q <= head_cut_sent_d;
      carried_q <= carried_d;
      spill_q <= spill_d;
      if (push_i) begin
        last_lane_q <= push_lane_i;
      end
    end
  end

  // Assertions
  `ND_ASSERT(push_never_full_a, push_i |-> push_ready_o, clk_i, rst_ni)
  `ND_ASSERT(push_not_with_flush_a, !(push_i && (flush_i || stop_i)), clk_i, rst_ni)
  `ND_ASSERT(one_offer_a, !(forward_valid_o && cut_valid_o), clk_i, rst_ni)
  `ND_ASSERT(pop_only_offered_a, forward_pop_i |-> forward_valid_o, clk_i, rst_ni)
  `ND_ASSERT(take_only_offered_a, cut_take_i |-> cut_valid_o, clk_i, rst_ni)
  `ND_ASSERT(count_in_range_a, count <= CountWidth'(DEPTH), clk_i, rst_ni)
  `ND_ASSERT(cut_only_before_new_stream_a,
             (head_valid && head.cut_before) |-> head.payload[NewStreamBit], clk_i, rst_ni)
  `ND_ASSERT(
      carried_in_fifo_a,
      (int'(carried_q[0]) + int'(carried_q[1]) + int'(carried_q[2]) + int'(carried_q[3])) <= int'(count),
      clk_i, rst_ni)
  `ND_ASSERT(forward_held_a,
             (forward_valid_o && !forward_pop_i) |=> (flush_i || (forward_valid_o && $stable
             ({forward_payload_o, forward_lane_o}))), clk_i, rst_ni)
  `ND_ASSERT(cut_held_a, (cut_valid_o && !cut_take_i && !flush_i) |=> (cut_valid_o && $stable
                         (cut_lane_o)), clk_i, rst_ni)
  `ND_ASSERT_KNOWN(control_known_a, {push_i, stop_i, flush_i, forward_pop_i, cut_take_i}, clk_i,
                   rst_ni)
  `ND_COVER(full_c, !push_ready_o, clk_i, rst_ni)
  `ND_COVER(cut_ahead_of_payload_c, head_cut_pending, clk_i, rst_ni)
  `ND_COVER(cut_alone_c, tail_offer && cut_take_i, clk_i, rst_ni)
  `ND_COVER(flush_held_c, flush_i && head_valid, clk_i, rst_ni)
  `ND_COVER(flush_carried_c, flush_i && (carried_q != '0), clk_i, rst_ni)
  `ND_COVER(spill_two_lanes_c, spill_any && ((spill_owed & (spill_owed - 1'b1)) != '0), clk_i,
            rst_ni)
  `ND_COVER(lane_change_waits_c,
            head_valid && (count > CountWidth'(1)) && push_i && (push_lane_i != head.lane), clk_i,
            rst_ni)

endmodule
