// Far end of one column link: the item pipe from the column foot, the
// end-of-column buffer beside the event builder and the credit pipe back.
// Both pipes are HOPS registers deep, one register per hop of at most 2 mm.

`include "nd_assert.svh"

module nd_column_link
  import nd_pkg::*;
#(
    parameter int unsigned HOPS = 1
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   link_valid_i,
    input  nd_chain_item_t                         link_item_i,
    output logic                                   link_credit_o,
    output logic                                   flushed_o,
    output logic           [EocDropCountWidth-1:0] hits_dropped_o,
    output logic           [    EocCountWidth-1:0] reads_dropped_o,
    output logic                                   eoc_valid_o,
    output nd_chain_item_t                         eoc_item_o,
    input  logic                                   eoc_pop_i,
    output logic                                   readback_valid_o,
    output nd_chain_item_t                         readback_item_o,
    input  logic                                   readback_ready_i
);

  localparam int unsigned ItemWidth = $bits(nd_chain_item_t);

  // A credit is out for 2 x HOPS + 4 cycles, from the send at the foot to its
  // return there, so the buffer must hold at least that many items for one
  // item a cycle.
  if (EocDepth < 2 * HOPS + 4) begin : gen_depth_check
    $error("nd_column_link: EocDepth does not cover the credit round trip");
  end

  // Item pipe
  logic buffer_valid;
  nd_chain_item_t buffer_item;

  nd_pipe #(
      .WIDTH(1 + ItemWidth),
      .DEPTH(HOPS)
  ) u_item_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({link_valid_i, link_item_i}),
      .q_o   ({buffer_valid, buffer_item})
  );

  // Buffer
  logic credit;
  logic [EocCountWidth-1:0] held;

  nd_eoc_buffer #(
      .DEPTH(EocDepth)
  ) u_buffer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_valid_i      (buffer_valid),
      .in_item_i       (buffer_item),
      .credit_o        (credit),
      .held_o          (held),
      .flushed_o       (flushed_o),
      .hits_dropped_o  (hits_dropped_o),
      .reads_dropped_o (reads_dropped_o),
      .eoc_valid_o     (eoc_valid_o),
      .eoc_item_o      (eoc_item_o),
      .eoc_pop_i       (eoc_pop_i),
      .readback_valid_o(readback_valid_o),
      .readback_item_o (readback_item_o),
      .readback_ready_i(readback_ready_i)
  );

  // Credit pipe
  nd_pipe #(
      .WIDTH(1),
      .DEPTH(HOPS)
  ) u_credit_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (credit),
      .q_o   (link_credit_o)
  );

  // Credits held on this side
  // Items on the item pipe, the buffer's entries and owed credits, and credits
  // on the credit pipe. With the column's credits and its foot register they
  // add up to EocDepth, which the chip top checks.
`ifndef SYNTHESIS
  logic [EocCountWidth:0] in_flight;

  always_comb begin
    in_flight = (EocCountWidth + 1)'(held);
    for (int unsigned stage = 0; stage < HOPS; stage++) begin
      logic [1+ItemWidth-1:0] stage_word;
      stage_word = u_item_pipe.gen_stages.stage_q[stage];
      if (stage_word[ItemWidth] && (stage_word[ItemWidth-1-:2] != ItemFlush)) begin
        in_flight = in_flight + 1'b1;
      end
      if (u_credit_pipe.gen_stages.stage_q[stage][0]) begin
        in_flight = in_flight + 1'b1;
      end
    end
  end

  `ND_ASSERT(in_flight_in_range_a, in_flight <= (EocCountWidth + 1)'(EocDepth), clk_i, rst_ni)
`endif

  `ND_ASSERT_KNOWN(link_known_a, link_valid_i, clk_i, rst_ni)
  `ND_ASSERT(link_item_known_a, link_valid_i |-> !$isunknown(link_item_i), clk_i, rst_ni)

endmodule
