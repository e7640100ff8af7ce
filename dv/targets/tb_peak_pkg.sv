// Peak occupancies seen by the target runs
package tb_peak_pkg;

  typedef enum int {
    PeakTriggerTable,
    PeakEocBuffer,
    PeakCoreQueue,
    PeakPayloadBuffer,
    PeakPayloadQueue,
    PeakKinds
  } peak_kind_e;

  // The peaks are kept in C, because a block that Verilator builds on its own
  // gets its own copy of every package variable
  import "DPI-C" function void tb_peak_note(
    input int kind,
    input int value
  );
  import "DPI-C" function int tb_peak_value(input int kind);

endpackage
