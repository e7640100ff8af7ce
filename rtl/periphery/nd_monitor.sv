// Monitor counters. Every unit hands us an increment each cycle for its own
// counter, and we add it into a 32-bit counter that wraps. All counters are
// visible at once, to register reads and to the monitor service frames. A
// clear from MON_CONTROL wins over an increment in the same cycle.

`include "nd_assert.svh"

module nd_monitor
  import nd_pkg::*;
#(
    parameter int unsigned IncrementWidth = HitSumWidth,
    parameter int unsigned NumCounters = NumMonitorCounters
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       clear_i,
    input  logic [NumCounters-1:0][IncrementWidth-1:0] increment_i,
    output logic [NumCounters-1:0][  MonitorWidth-1:0] value_o
);

  logic [NumCounters-1:0][MonitorWidth-1:0] count_d;
  logic [NumCounters-1:0][MonitorWidth-1:0] count_q;

  // Counters
  always_comb begin
    for (int k = 0; k < NumCounters; k++) begin
      if (clear_i) begin
        count_d[k] = '0;
      end else begin
        count_d[k] = count_q[k] + MonitorWidth'(increment_i[k]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign value_o = count_q;

  `ND_ASSERT(clear_wins_a, clear_i |=> (count_q == '0), clk_i, rst_ni)

endmodule
