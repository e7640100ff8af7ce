// Lane scrambler x^58 + x^39 + 1, one 64-bit payload per call

`include "nd_assert.svh"

module nd_framer_scrambler
  import nd_pkg::*;
(
    input  logic [  PayloadWidth-1:0] payload_i,
    input  logic [ScramblerWidth-1:0] state_i,
    output logic [  PayloadWidth-1:0] payload_o,
    output logic [ScramblerWidth-1:0] state_o
);

  localparam int unsigned TapNear = 38;
  localparam int unsigned TapFar = ScramblerWidth - 1;

  // The loop unrolls into at most five XOR terms per output bit, because the
  // taps reach back 39 and 58 bits and a payload is only 64 bits long.
  always_comb begin
    logic [ScramblerWidth-1:0] state;
    state = state_i;
    for (int unsigned bit_index = 0; bit_index < PayloadWidth; bit_index++) begin
      payload_o[bit_index] = payload_i[bit_index] ^ state[TapNear] ^ state[TapFar];
      state = {state[ScramblerWidth-2:0], payload_o[bit_index]};
    end
    state_o = state;
  end

endmodule
