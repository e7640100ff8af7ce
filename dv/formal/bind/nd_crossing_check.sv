// Crossing of every record inside its trigger's window, bound into nd_periphery
//
// The data gives a record's crossing only with the fine time on, so we check
// the stamp bits of every record here, whatever the output mode. A record
// whose stamp bits fall outside its trigger's window means that the matrix
// and the trigger table count stamps differently.

`include "nd_assert.svh"

module nd_crossing_check
  import nd_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     header_i,
    input logic [StampLowWidth-1:0] window_start_i,
    input logic                     record_i,
    input logic [StampLowWidth-1:0] stamp_low_i,
    input logic [  WindowWidth-1:0] window_code_i
);

  logic [StampLowWidth-1:0] window_start_q;
  logic [StampLowWidth-1:0] crossing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_start_q <= '0;
    end else if (header_i) begin
      window_start_q <= window_start_i;
    end
  end

  assign crossing = stamp_low_i - window_start_q;

  // The window cannot change under an event, because settling waits for an
  // empty table and the entry is held until its event has left the builder
  `ND_ASSERT(record_in_window_a, record_i |-> (crossing <= window_code_i), clk_i, rst_ni)
  `ND_COVER(record_late_in_window_c, record_i && (crossing != '0), clk_i, rst_ni)

endmodule
