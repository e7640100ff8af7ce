// Broadcast fanout of nd_periphery, with its word typed as the periphery's feed

module m25_bcast_fanout
  import nd_pkg::*;
  import m25_proof_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  feed_t         feed_i,
    output column_feeds_t feeds_o
);

  nd_floor_fanout #(
      .WIDTH      ($bits(feed_t)),
      .NUM_COLUMNS(NumColumns),
      .DEPTH      (PeripheryHops)
  ) u_fanout (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (feed_i),
      .q_o   (feeds_o)
  );

endmodule
