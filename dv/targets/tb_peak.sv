// Largest value of one occupancy count, folded into the run's peak of its kind.
// It wakes only when the count changes, so idle cores cost nothing.
module tb_peak
  import tb_peak_pkg::*;
#(
    parameter peak_kind_e KIND = PeakTriggerTable
) (
    input logic        rst_ni,
    input logic [31:0] value_i
);

  int unsigned local_peak = 0;
  bit reset_seen = 1'b0;

  // A two-state run starts from random register values, which $isunknown
  // cannot tell apart, so counts are taken only once a reset has been seen
  always @(value_i or rst_ni) begin
    if (rst_ni === 1'b0) reset_seen = 1'b1;
    if (reset_seen && rst_ni === 1'b1 && !$isunknown(value_i) && value_i > local_peak) begin
      local_peak = value_i;
      tb_peak_note(KIND, int'(local_peak));
    end
  end

endmodule
