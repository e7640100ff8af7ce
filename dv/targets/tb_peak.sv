// Largest value of one occupancy count, folded into the run's peak of its kind.
// It wakes only when the count changes, so idle cores cost nothing.
module tb_peak
  import tb_peak_pkg::*;
#(
    parameter peak_kind_e KIND = PeakTriggerTable
) (
    input logic [31:0] value_i
);

  int unsigned local_peak = 0;

  always @(value_i) begin
    if (!$isunknown(value_i) && value_i > local_peak) begin
      local_peak = value_i;
      tb_peak_note(KIND, int'(local_peak));
    end
  end

endmodule
