// Register package against the C register header and the specification's tables

module tb_regmap;
  import nd_pkg::*;
  import nd_reg_pkg::*;

  import "DPI-C" function int regmap_register(
    input string name,
    input int value
  );
  import "DPI-C" function int regmap_reset(
    input string name,
    input int value
  );
  import "DPI-C" function int regmap_package_reset(
    input string name,
    input int value
  );
  import "DPI-C" function int regmap_field(
    input string name,
    input int value
  );
  import "DPI-C" function int regmap_lane_code(
    input string lanes,
    input int value
  );
  import "DPI-C" function int regmap_enum(
    input string kind,
    input string name,
    input int value
  );
  import "DPI-C" function int regmap_port(
    input string name,
    input string direction,
    input int width_small,
    input int width_large
  );
  import "DPI-C" function int regmap_finish(
    input int monitor_count,
    input int monitor_count_merge
  );

  localparam int unsigned SizeSmall = 16;
  localparam int unsigned SizeLarge = 384;

  int errors = 0;

  initial begin
    nd_out_mode_t mode;
    nd_pixel_config_t pixel;
    nd_monitor_index_e monitor;
    nd_input_monitor_e input_monitor;
    nd_merge_control_t merge;
    nd_readback_source_e source;
    nd_count_select_e counter;

    // Addresses
    void'(regmap_register("CHIP_INFO", int'(RegChipInfo)));
    void'(regmap_register("TRIG_LATENCY", int'(RegTrigLatency)));
    void'(regmap_register("TRIG_WINDOW", int'(RegTrigWindow)));
    void'(regmap_register("TRIG_CONTROL", int'(RegTrigControl)));
    void'(regmap_register("OUTPUT_MODE", int'(RegOutputMode)));
    void'(regmap_register("STREAM_EVENTS", int'(RegStreamEvents)));
    void'(regmap_register("SERVICE_RATIO", int'(RegServiceRatio)));
    void'(regmap_register("BUILD_TIMEOUT", int'(RegBuildTimeout)));
    void'(regmap_register("RESYNC_BOUND", int'(RegResyncBound)));
    void'(regmap_register("COL_ENABLE_0", int'(RegColEnable0)));
    void'(regmap_register("COL_ENABLE_1", int'(RegColEnable1)));
    void'(regmap_register("COL_ENABLE_2", int'(RegColEnable2)));
    void'(regmap_register("COL_ENABLE_3", int'(RegColEnable3)));
    void'(regmap_register("CAL_CONTROL", int'(RegCalControl)));
    void'(regmap_register("INJECT_ROW_MASK", int'(RegInjectRowMask)));
    void'(regmap_register("INJECT_COL_MASK", int'(RegInjectColMask)));
    void'(regmap_register("PIX_ROW", int'(RegPixRow)));
    void'(regmap_register("PIX_PAIR", int'(RegPixPair)));
    void'(regmap_register("PIX_WRITE", int'(RegPixWrite)));
    void'(regmap_register("PIX_READ", int'(RegPixRead)));
    void'(regmap_register("CORE_SELECT", int'(RegCoreSelect)));
    void'(regmap_register("CORE_READ", int'(RegCoreRead)));
    void'(regmap_register("MON_CONTROL", int'(RegMonControl)));
    void'(regmap_register("STATUS", int'(RegStatus)));
    void'(regmap_register("MERGE_CONTROL", int'(RegMergeControl)));
    void'(regmap_register("DATA_PACE", int'(RegDataPace)));
    void'(regmap_register("MONITOR_BASE", int'(RegMonitorBase)));
    void'(regmap_register("MONITOR_32", int'(RegMonitor32)));

    // Reset values
    void'(regmap_reset("CHIP_INFO", int'(ChipRevision)));
    void'(regmap_reset("TRIG_LATENCY", int'(ResetLatency)));
    void'(regmap_reset("TRIG_WINDOW", int'(ResetWindowCode)));
    void'(regmap_reset("OUTPUT_MODE", int'(ResetOutputMode)));
    void'(regmap_reset("STREAM_EVENTS", int'(ResetStreamEvents)));
    void'(regmap_reset("SERVICE_RATIO", int'(ResetServiceRatio)));
    void'(regmap_reset("BUILD_TIMEOUT", int'(ResetBuildTimeout)));
    void'(regmap_reset("RESYNC_BOUND", int'(ResetResyncBound)));
    void'(regmap_reset("CAL_CONTROL", int'(ResetInjectWidth)));
    void'(regmap_reset("INJECT_ROW_MASK", int'(ResetInjectMask)));
    void'(regmap_reset("INJECT_COL_MASK", int'(ResetInjectMask)));
    void'(regmap_reset("MERGE_CONTROL", int'(ResetMergeControl)));
    void'(regmap_reset("DATA_PACE", int'(ResetDataPace)));
    // Every column is enabled after reset
    for (int index = 0; index < 4; index++) begin
      void'(regmap_package_reset(
          $sformatf(
              "COL_ENABLE_%0d", index
          ),
          int'({NumColumnsMax{1'b1}} >> (RegDataWidth * index)) & 'hFFFF
      ));
    end

    // Fields
    mode = '0;
    mode.raw_map = 1'b1;
    void'(regmap_field("OUTPUT_MODE.raw_map", int'(mode)));
    mode = '0;
    mode.tot_off = 1'b1;
    void'(regmap_field("OUTPUT_MODE.tot_off", int'(mode)));
    mode = '0;
    mode.prefix_table = '1;
    void'(regmap_field("OUTPUT_MODE.prefix_table", int'(mode)));
    mode = '0;
    mode.bcid_enable = 1'b1;
    void'(regmap_field("OUTPUT_MODE.bcid_enable", int'(mode)));
    mode = '0;
    mode.l1id_enable = 1'b1;
    void'(regmap_field("OUTPUT_MODE.l1id_enable", int'(mode)));
    mode = '0;
    mode.lanes = nd_lane_code_e'('1);
    void'(regmap_field("OUTPUT_MODE.lanes", int'(mode)));
    mode = '0;
    mode.fine_time = 1'b1;
    void'(regmap_field("OUTPUT_MODE.fine_time", int'(mode)));
    mode = '0;
    mode.source_field = 1'b1;
    void'(regmap_field("OUTPUT_MODE.source_field", int'(mode)));
    for (int index = 0; index < NumInputs; index++) begin
      merge = '0;
      merge.inputs[index].enable = 1'b1;
      void'(regmap_field($sformatf("MERGE_CONTROL.input %0d enable", index), int'(merge)));
      merge = '0;
      merge.inputs[index].lane = '1;
      void'(regmap_field($sformatf("MERGE_CONTROL.input %0d lane", index), int'(merge)));
    end
    void'(regmap_field("DATA_PACE.pace", (1 << DataPaceWidth) - 1));
    void'(regmap_field("STATUS.table entries held", (1 << (TagWidth + 1)) - 1));
    void'(regmap_field("STATUS.settling", 1 << StatusSettlingBit));
    void'(regmap_field("STATUS.aligned", 1 << StatusAlignedBit));
    void'(regmap_field(
        "STATUS.active lane code", ((1 << LaneCodeWidth) - 1) << StatusLaneCodeLowBit
    ));
    void'(regmap_field("STATUS.input lock", ((1 << NumInputs) - 1) << StatusInputLockLowBit));
    void'(regmap_field("STATUS.forwarding", ((1 << NumInputs) - 1) << StatusForwardingLowBit));
    void'(regmap_field("READBACK.layout", 1 << ReadbackLayoutBit));
    void'(regmap_field("READBACK.origin", ((1 << SourceWidth) - 1) << ReadbackOriginLowBit));
    void'(regmap_field("BLOCK.idle", int'(BlockIdle)));
    void'(regmap_field("BLOCK.readback", int'(BlockReadback)));
    void'(regmap_field("BLOCK.monitor", int'(BlockMonitor)));
    void'(regmap_field("BLOCK.cut", int'(BlockCut)));
    void'(regmap_field("INPUTS.count", NumInputs));
    void'(regmap_lane_code("1", int'(Lanes1)));
    void'(regmap_lane_code("2", int'(Lanes2)));
    void'(regmap_lane_code("4", int'(Lanes4)));
    void'(regmap_field("CAL_CONTROL.digital width", (1 << InjectWidthWidth) - 1));
    void'(regmap_field("CAL_CONTROL.step", 1 << InjectWidthWidth));
    void'(regmap_field(
        "CAL_CONTROL.fine_phase", ((1 << FinePhaseWidth) - 1) << (InjectWidthWidth + 1)
    ));
    void'(regmap_field("CORE_SELECT.core column", (1 << CoreColWidth) - 1));
    void'(regmap_field("CORE_SELECT.core row", ((1 << CoreRowWidth) - 1) << CoreColWidth));
    pixel = '0;
    pixel.trim = '1;
    void'(regmap_field("PIXEL.trim", int'(pixel)));
    pixel = '0;
    pixel.mask = 1'b1;
    void'(regmap_field("PIXEL.mask", int'(pixel)));
    pixel = '0;
    pixel.inject_enable = 1'b1;
    void'(regmap_field("PIXEL.inject_enable", int'(pixel)));
    pixel = '0;
    pixel.hitor_enable = 1'b1;
    void'(regmap_field("PIXEL.hitor_enable", int'(pixel)));
    pixel = '0;
    pixel.fine_enable = 1'b1;
    void'(regmap_field("PIXEL.fine_enable", int'(pixel)));

    // Every member of the counter and source enums
    monitor = monitor.first();
    do begin
      void'(regmap_enum("monitor", monitor.name(), int'(monitor)));
      monitor = monitor.next();
    end while (monitor != monitor.first());
    input_monitor = input_monitor.first();
    do begin
      void'(regmap_enum("monitor", input_monitor.name(), int'(input_monitor)));
      input_monitor = input_monitor.next();
    end while (input_monitor != input_monitor.first());
    source = source.first();
    do begin
      void'(regmap_enum("source", source.name(), int'(source)));
      source = source.next();
    end while (source != source.first());
    counter = counter.first();
    do begin
      void'(regmap_enum("core", counter.name(), int'(counter)));
      counter = counter.next();
    end while (counter != counter.first());

    // Ports of nd_top, at two matrix sizes
    void'(regmap_port("clk_i", "in", 1, 1));
    void'(regmap_port("rst_ni", "in", 1, 1));
    void'(regmap_port("chip_id_i", "in", ChipIdWidth, ChipIdWidth));
    void'(regmap_port("cmd_symbol_i", "in", SymbolWidth, SymbolWidth));
    void'(regmap_port("cmd_valid_i", "in", 1, 1));
    void'(regmap_port("cmd_lock_i", "in", 1, 1));
    void'(regmap_port("disc_i", "in", SizeSmall * SizeSmall, SizeLarge * SizeLarge));
    void'(regmap_port(
        "trim_o", "out", TrimWidth * SizeSmall * SizeSmall, TrimWidth * SizeLarge * SizeLarge
    ));
    void'(regmap_port("inject_o", "out", SizeSmall * SizeSmall, SizeLarge * SizeLarge));
    void'(regmap_port("lane_frame_o", "out", NumLanes * FrameWidth, NumLanes * FrameWidth));
    void'(regmap_port("lane_valid_o", "out", NumLanes, NumLanes));
    void'(regmap_port("lane_ready_i", "in", NumLanes, NumLanes));
    void'(regmap_port("merge_frame_i", "in", NumInputs * FrameWidth, NumInputs * FrameWidth));
    void'(regmap_port("merge_valid_i", "in", NumInputs, NumInputs));
    void'(regmap_port("merge_lock_i", "in", NumInputs, NumInputs));

    errors = regmap_finish(NumMonitorCounters, NumMonitorCountersMerge);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("register header, package and specification differ in %0d places", errors);
    end
    $finish;
  end

endmodule
