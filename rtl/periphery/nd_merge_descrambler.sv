// Input descrambler x^58 + x^39 + 1, one 64-bit payload per call

`include "nd_assert.svh"

module nd_merge_descrambler
  import nd_pkg::*;
(
    input  logic [  PayloadWidth-1:0] payload_i,
    input  logic [ScramblerWidth-1:0] state_i,
    output logic [  PayloadWidth-1:0] payload_o,
    output logic [ScramblerWidth-1:0] state_o
);

  localparam int unsigned TapNear = 38;
  localparam int unsigned TapFar = ScramblerWidth - 1;

  // The state holds the last 58 line bits received, so every output bit is
  // a three-input XOR of line bits and no output feeds back.
  always_comb begin
    logic [ScramblerWidth-1:0] state;
    state = state_i;
    for (int unsigned bit_index = 0; bit_index < PayloadWidth; bit_index++) begin
      payload_o[bit_index] = payload_i[bit_index] ^ state[TapNear] ^ state[TapFar];
      state = {state[ScramblerWidth-2:0], payload_i[bit_index]};
    end
    state_o = state;
  end

endmodule
