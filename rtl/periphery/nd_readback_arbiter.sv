// Round-robin arbiter with a two-entry output queue.
// The input granted last has the lowest priority in the next round. Grants are
// made only while the output queue has room, and its ready comes from a flop,
// so arbiters can be chained without a combinational ready path between them.

`include "nd_assert.svh"

module nd_readback_arbiter #(
    parameter int unsigned NUM_INPUTS = 8,
    parameter int unsigned WIDTH = 8
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic [NUM_INPUTS-1:0]            in_valid_i,
    output logic [NUM_INPUTS-1:0]            in_ready_o,
    input  logic [NUM_INPUTS-1:0][WIDTH-1:0] in_data_i,
    output logic                             out_valid_o,
    input  logic                             out_ready_i,
    output logic [     WIDTH-1:0]            out_data_o
);

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);

  logic [NUM_INPUTS-1:0] priority_mask_d, priority_mask_q;
  logic [NUM_INPUTS-1:0] masked_requests;
  logic [NUM_INPUTS-1:0] masked_grant;
  logic [NUM_INPUTS-1:0] plain_grant;
  logic [NUM_INPUTS-1:0] grant;
  logic [NUM_INPUTS-1:0] grant_and_above;
  logic [WIDTH-1:0] granted_data;
  logic queue_ready;
  logic push;
  logic [QueueCountWidth-1:0] queue_count;

  // Lowest set bit of each request vector
  assign masked_requests = in_valid_i & priority_mask_q;
  assign masked_grant = masked_requests & (~masked_requests + 1'b1);
  assign plain_grant = in_valid_i & (~in_valid_i + 1'b1);
  assign grant = (masked_requests != '0) ? masked_grant : plain_grant;
  assign push = queue_ready && (in_valid_i != '0);
  assign in_ready_o = queue_ready ? grant : '0;

  // Priority mask: inputs above the last grant
  assign grant_and_above = ~(grant - 1'b1);
  assign priority_mask_d = push ? (grant_and_above & ~grant) : priority_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_mask_q <= '0;
    end else begin
      priority_mask_q <= priority_mask_d;
    end
  end

  // Granted data
  always_comb begin
    granted_data = '0;
    for (int unsigned input_index = 0; input_index < NUM_INPUTS; input_index++) begin
      granted_data |= grant[input_index] ? in_data_i[input_index] : '0;
    end
  end

  // Output queue
  nd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (queue_ready),
      .in_data_i  (granted_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (queue_count)
  );

  // Assertions
  `ND_ASSERT(grant_one_hot_a, $onehot0(grant), clk_i, rst_ni)
  `ND_ASSERT(grant_requested_a, (grant & ~in_valid_i) == '0, clk_i, rst_ni)
  `ND_ASSERT(grant_when_requested_a, (in_valid_i != '0) |-> (grant != '0), clk_i, rst_ni)
  `ND_ASSERT(queue_in_range_a, queue_count <= QueueCountWidth'(QueueDepth), clk_i, rst_ni)
  `ND_ASSERT_KNOWN(valid_known_a, {in_valid_i, out_ready_i}, clk_i, rst_ni)
  `ND_ASSERT_HANDSHAKE(out_handshake_a, out_valid_o, out_ready_i, out_data_o, clk_i, rst_ni)
  `ND_COVER(contention_c, !$onehot0(in_valid_i), clk_i, rst_ni)

endmodule
