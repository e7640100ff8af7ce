// Mutant m24 against the unchanged service frame count, both from reset.
// The mutant shifts ones instead of zeros into the bottom of the dividend. A
// bit shifted in at step k reaches the top bit, the one the division reads, at
// step k + COUNT_WIDTH, and the division stops after COUNT_WIDTH steps, so it
// is never read. The invariants below make that inductive.

module miter (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       take_i,
    input logic [7:0] service_ratio_i
);

  localparam int unsigned CountWidth = 48;
  localparam logic [1:0] Dividing = 2'd1;
  localparam logic [5:0] LastBit = 6'(CountWidth - 1);

  logic gold_due;
  logic gate_due;
  logic started = 1'b0;
  logic [CountWidth-1:0] difference;

  nd_framer_service_count #(
      .COUNT_WIDTH(CountWidth)
  ) u_gold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .take_i         (take_i),
      .service_ratio_i(service_ratio_i),
      .service_due_o  (gold_due)
  );

  nd_framer_service_count_mutant #(
      .COUNT_WIDTH(CountWidth)
  ) u_gate (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .take_i         (take_i),
      .service_ratio_i(service_ratio_i),
      .service_due_o  (gate_due)
  );

  assign difference = u_gold.dividend_q ^ u_gate.dividend_q;

  // Reset in the first cycle
  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
  end

  // Same output, same state but for the dividend bits below the bit index
  always_comb begin
    if (started) begin
      assert (gold_due == gate_due);
      assert (u_gold.state_q == u_gate.state_q);
      assert (u_gold.due_q == u_gate.due_q);
      assert (u_gold.frame_count_q == u_gate.frame_count_q);
      assert (u_gold.ratio_q == u_gate.ratio_q);
      assert (u_gold.position_q == u_gate.position_q);
      assert (u_gold.target_q == u_gate.target_q);
      assert (u_gold.bit_index_q == u_gate.bit_index_q);
      assert (u_gold.remainder_q == u_gate.remainder_q);
      assert (u_gold.lag_q == u_gate.lag_q);
      if (u_gold.state_q == Dividing) begin
        assert (u_gold.bit_index_q <= LastBit);
        assert ((difference >> u_gold.bit_index_q) == '0);
      end
    end
  end

endmodule
