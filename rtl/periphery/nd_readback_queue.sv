// Readback queue of the service frames. Register reads, matrix readbacks and
// the readbacks forwarded from the input lanes share one queue, which takes
// one entry a cycle: a register read first, then a matrix readback, then the
// inputs' entries in turn. Each entry keeps its origin (0 own, k+1 from input
// k). An entry that meets a full queue is dropped and counted, wherever it
// came from, so an input's entry is dealt with as soon as it is granted.

`include "nd_assert.svh"

module nd_readback_queue
  import nd_pkg::*;
#(
    parameter int unsigned DEPTH = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Own entries
    input  logic         register_valid_i,
    input  nd_readback_t register_entry_i,
    input  logic         matrix_valid_i,
    input  nd_readback_t matrix_entry_i,
    output logic         matrix_ready_o,

    // Entries of the inputs
    input  logic         [NumInputs-1:0] forward_valid_i,
    input  nd_readback_t [NumInputs-1:0] forward_entry_i,
    output logic         [NumInputs-1:0] forward_ready_o,

    // Head
    output logic                           out_valid_o,
    output nd_readback_t                   out_entry_o,
    output logic         [SourceWidth-1:0] out_origin_o,
    input  logic                           out_pop_i,

    output logic dropped_o
);

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  // Turn of the inputs
  // Inputs above the last one served go first, so a waiting input is served
  // within NumInputs free slots of the queue.
  logic forward_slot;
  logic [NumInputs-1:0] priority_mask_d, priority_mask_q;
  logic [NumInputs-1:0] masked_requests;
  logic [NumInputs-1:0] masked_pick;
  logic [NumInputs-1:0] plain_pick;
  logic [NumInputs-1:0] pick;
  logic [NumInputs-1:0] forward_grant;

  assign forward_slot = !register_valid_i && !matrix_valid_i;
  assign masked_requests = forward_valid_i & priority_mask_q;
  assign masked_pick = masked_requests & (~masked_requests + 1'b1);
  assign plain_pick = forward_valid_i & (~forward_valid_i + 1'b1);
  assign pick = (masked_requests != '0) ? masked_pick : plain_pick;
  assign forward_grant = forward_slot ? pick : '0;
  assign forward_ready_o = forward_grant;
  assign priority_mask_d = (forward_grant != '0) ? (~(pick - 1'b1) & ~pick) : priority_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_mask_q <= '0;
    end else begin
      priority_mask_q <= priority_mask_d;
    end
  end

  // Entry to push
  nd_origin_readback_t granted_entry;
  nd_origin_readback_t queue_entry;
  nd_origin_readback_t head;
  logic queue_push;
  logic queue_ready;
  logic [CountWidth-1:0] queue_count;

  always_comb begin
    granted_entry = '0;
    for (int unsigned index = 0; index < NumInputs; index++) begin
      if (forward_grant[index]) begin
        granted_entry.origin = SourceWidth'(index + 1);
        granted_entry.entry  = forward_entry_i[index];
      end
    end
  end

  always_comb begin
    queue_entry = '0;
    if (register_valid_i) begin
      queue_entry.entry = register_entry_i;
    end else if (matrix_valid_i) begin
      queue_entry.entry = matrix_entry_i;
    end else begin
      queue_entry = granted_entry;
    end
  end

  assign matrix_ready_o = !register_valid_i;
  assign queue_push = register_valid_i || matrix_valid_i || (forward_grant != '0);

  // Queue
  nd_fifo #(
      .WIDTH($bits(nd_origin_readback_t)),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (queue_push),
      .in_ready_o (queue_ready),
      .in_data_i  (queue_entry),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_pop_i),
      .out_data_o (head),
      .count_o    (queue_count)
  );

  assign out_entry_o  = head.entry;
  assign out_origin_o = head.origin;
  assign dropped_o    = queue_push && !queue_ready;

  // Assertions
  `ND_ASSERT(pop_when_valid_a, out_pop_i |-> out_valid_o, clk_i, rst_ni)
  `ND_ASSERT(one_grant_a, $onehot0(forward_grant), clk_i, rst_ni)
  `ND_ASSERT(grant_requested_a, (forward_grant & ~forward_valid_i) == '0, clk_i, rst_ni)
  `ND_ASSERT(grant_in_free_slot_a, (forward_grant != '0) |-> forward_slot, clk_i, rst_ni)
  `ND_ASSERT(free_slot_granted_a,
             (forward_slot && (forward_valid_i != '0)) |-> (forward_grant != '0), clk_i, rst_ni)
  `ND_ASSERT(queue_count_in_range_a, queue_count <= CountWidth'(DEPTH), clk_i, rst_ni)
  `ND_ASSERT_KNOWN(forward_valid_known_a, forward_valid_i, clk_i, rst_ni)
  `ND_ASSERT_HANDSHAKE(out_held_a, out_valid_o, out_pop_i, head, clk_i, rst_ni)

  for (genvar index = 0; index < NumInputs; index++) begin : gen_input_assert
    `ND_ASSERT_HANDSHAKE(forward_held_a, forward_valid_i[index], forward_ready_o[index],
                         forward_entry_i[index], clk_i, rst_ni)
    `ND_COVER(forward_waits_c, forward_valid_i[index] && !forward_ready_o[index], clk_i, rst_ni)
    `ND_COVER(forward_dropped_c, forward_grant[index] && !queue_ready, clk_i, rst_ni)
  end

  `ND_COVER(forwards_meet_c, !$onehot0(forward_valid_i), clk_i, rst_ni)

endmodule
