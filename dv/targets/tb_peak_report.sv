// Prints the peak occupancies when the run ends
module tb_peak_report
  import tb_peak_pkg::*;
();

  final begin
    $display("peak trigger table     %0d of 32 entries", peak[PeakTriggerTable]);
    $display("peak EoC buffer        %0d entries", peak[PeakEocBuffer]);
    $display("peak core queue        %0d entries", peak[PeakCoreQueue]);
    $display("peak payload buffer    %0d of 1024 payloads", peak[PeakPayloadBuffer]);
    $display("peak payload queue     %0d entries", peak[PeakPayloadQueue]);
  end

endmodule
