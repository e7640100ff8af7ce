// Latch-based integrated clock gate.

`include "nd_assert.svh"

module nd_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef SYNTHESIS

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );

`else

  // Enable latch
  // The latch is open while the clock is low, so the enable can only change the
  // gated clock between pulses and never cuts one short.
  logic enable_latched;

  always_latch begin
    if (!clk_i) begin
      enable_latched = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && enable_latched;

`endif

  // An unknown enable would make the gated clock unknown
  `ND_ASSERT_KNOWN(enable_known_a, {en_i, test_en_i}, clk_i, 1'b1)

endmodule
