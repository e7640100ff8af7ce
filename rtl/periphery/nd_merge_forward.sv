// Forward FIFO of one merge input, with the cut frames owed between its payloads.
// A cut owed after the last payload pushed is carried by the next payload
// pushed and offered just before it, or offered alone once the FIFO has run
// empty. Payloads and cuts are offered one at a time in arrival order, so a
// lane change never overtakes a payload still waiting for the old lane.

`include "nd_assert.svh"

module nd_merge_forward
  import nd_pkg::*;
#(
    parameter int unsigned DEPTH = 16,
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

  localparam int unsigned NewStreamBit = PayloadWidth - 1;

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
  logic head_cut_pending;
  logic tail_offer;
  logic head_cut_taken;
  logic tail_cut_taken;

  // Offers
  assign head_cut_pending = head_valid && head.cut_before && !head_cut_sent_q;
  assign tail_offer = !head_valid && tail_cut_q;
  assign head_cut_taken = cut_take_i && head_cut_pending;
  assign tail_cut_taken = cut_take_i && tail_offer;

  assign cut_valid_o = head_cut_pending || tail_offer;
  assign cut_lane_o = head_cut_pending ? head.cut_lane : tail_lane_q;

  assign forward_valid_o = head_valid && !head_cut_pending && !flush_i;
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

  // Owed cuts
  // A flush leaves at most one cut owed: the one waiting in front of the head,
  // or one for the head's own stream when part of that stream has already
  // left. Later streams in the FIFO have sent nothing, so they need no cut.
  always_comb begin
    tail_cut_d  = tail_cut_q;
    tail_lane_d = tail_lane_q;
    if (tail_cut_taken || push_i) begin
      tail_cut_d = 1'b0;
    end
    if (stop_i) begin
      tail_cut_d  = 1'b1;
      tail_lane_d = last_lane_q;
    end
    if (flush_i && head_valid) begin
      tail_cut_d = 1'b0;
      if (head_cut_pending && !head_cut_taken) begin
        tail_cut_d  = 1'b1;
        tail_lane_d = head.cut_lane;
      end else if (!head.payload[NewStreamBit]) begin
        tail_cut_d  = 1'b1;
        tail_lane_d = head.lane;
      end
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_cut_q <= 1'b0;
      tail_lane_q <= '0;
      last_lane_q <= '0;
      head_cut_sent_q <= 1'b0;
    end else begin
      tail_cut_q <= tail_cut_d;
      tail_lane_q <= tail_lane_d;
      head_cut_sent_q <= head_cut_sent_d;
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
  `ND_ASSERT(forward_held_a,
             (forward_valid_o && !forward_pop_i) |=> (flush_i || (forward_valid_o && $stable
             ({forward_payload_o, forward_lane_o}))), clk_i, rst_ni)
  `ND_ASSERT(cut_held_a, (cut_valid_o && !cut_take_i) |=> (cut_valid_o && $stable(cut_lane_o)),
             clk_i, rst_ni)
  `ND_ASSERT_KNOWN(control_known_a, {push_i, stop_i, flush_i, forward_pop_i, cut_take_i}, clk_i,
                   rst_ni)
  `ND_COVER(full_c, !push_ready_o, clk_i, rst_ni)
  `ND_COVER(cut_ahead_of_payload_c, head_cut_pending, clk_i, rst_ni)
  `ND_COVER(cut_alone_c, tail_offer && cut_take_i, clk_i, rst_ni)
  `ND_COVER(flush_held_c, flush_i && head_valid, clk_i, rst_ni)
  `ND_COVER(lane_change_waits_c,
            head_valid && (count > CountWidth'(1)) && (push_i && (push_lane_i != head.lane)),
            clk_i, rst_ni)

endmodule
