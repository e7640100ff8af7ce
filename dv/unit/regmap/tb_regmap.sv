// Register package against the C register header

module tb_regmap;
  import nd_pkg::*;
  import nd_reg_pkg::*;

  import "DPI-C" function int regmap_check(
    input string name,
    input int value
  );
  import "DPI-C" function int regmap_missing();

  int errors = 0;

  task automatic check(input string name, input int value);
    errors += regmap_check(name, value);
  endtask

  initial begin
    check("CHIP_INFO", int'(RegChipInfo));
    check("TRIG_LATENCY", int'(RegTrigLatency));
    check("TRIG_WINDOW", int'(RegTrigWindow));
    check("TRIG_CONTROL", int'(RegTrigControl));
    check("OUTPUT_MODE", int'(RegOutputMode));
    check("STREAM_EVENTS", int'(RegStreamEvents));
    check("SERVICE_RATIO", int'(RegServiceRatio));
    check("BUILD_TIMEOUT", int'(RegBuildTimeout));
    check("RESYNC_BOUND", int'(RegResyncBound));
    check("COL_ENABLE_0", int'(RegColEnable0));
    check("COL_ENABLE_1", int'(RegColEnable1));
    check("COL_ENABLE_2", int'(RegColEnable2));
    check("COL_ENABLE_3", int'(RegColEnable3));
    check("CAL_CONTROL", int'(RegCalControl));
    check("INJECT_ROW_MASK", int'(RegInjectRowMask));
    check("INJECT_COL_MASK", int'(RegInjectColMask));
    check("PIX_ROW", int'(RegPixRow));
    check("PIX_PAIR", int'(RegPixPair));
    check("PIX_WRITE", int'(RegPixWrite));
    check("PIX_READ", int'(RegPixRead));
    check("CORE_SELECT", int'(RegCoreSelect));
    check("CORE_READ", int'(RegCoreRead));
    check("MON_CONTROL", int'(RegMonControl));
    check("STATUS", int'(RegStatus));
    check("MONITOR_BASE", int'(RegMonitorBase));
    check("RESET_TRIG_LATENCY", int'(ResetLatency));
    check("RESET_TRIG_WINDOW", int'(ResetWindowCode));
    check("RESET_OUTPUT_MODE", int'(ResetOutputMode));
    check("RESET_STREAM_EVENTS", int'(ResetStreamEvents));
    check("RESET_SERVICE_RATIO", int'(ResetServiceRatio));
    check("RESET_BUILD_TIMEOUT", int'(ResetBuildTimeout));
    check("RESET_RESYNC_BOUND", int'(ResetResyncBound));
    check("RESET_INJECT_MASK", int'(ResetInjectMask));
    check("CHIP_REVISION", int'(ChipRevision[15:8]));
    check("MON_COUNT", int'(NumMonitorCounters));
    check("MON_HITS_OUT", int'(MonHitsOut));
    check("MON_HITS_LOST", int'(MonHitsLost));
    check("MON_TMR_CORRECTIONS", int'(MonTmrCorrections));
    check("MON_HITS_STORED", int'(MonHitsStored));
    check("MON_READBACK_DROPPED", int'(MonReadbackDropped));
    check("MON_HITS_DROPPED", int'(MonHitsDropped));
    check("READBACK_REGISTER", int'(SourceRegister));
    check("READBACK_PIXEL", int'(SourcePixel));
    check("READBACK_STORED", int'(SourceStored));
    check("READBACK_LOST", int'(SourceLost));
    check("READBACK_DROPPED", int'(SourceDropped));
    check("CORE_STORED", int'(CountStored));
    check("CORE_LOST", int'(CountLost));
    check("CORE_DROPPED", int'(CountDropped));
    errors += regmap_missing();

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("register header differs from the package in %0d places", errors);
    end
    $finish;
  end

endmodule
