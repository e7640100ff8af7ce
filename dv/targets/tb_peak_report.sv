// Prints the peak occupancies when the run ends
module tb_peak_report
  import tb_peak_pkg::*;
();

  final begin
    $display("peak trigger table     %0d of 32 entries", tb_peak_value(PeakTriggerTable));
    $display("peak EoC buffer        %0d entries", tb_peak_value(PeakEocBuffer));
    $display("peak core queue        %0d entries", tb_peak_value(PeakCoreQueue));
    $display("peak payload buffer    %0d of 1024 payloads", tb_peak_value(PeakPayloadBuffer));
    $display("peak payload queue     %0d entries", tb_peak_value(PeakPayloadQueue));
  end

endmodule
