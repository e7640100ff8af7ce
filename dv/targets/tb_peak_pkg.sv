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

  int unsigned peak[PeakKinds];

endpackage
