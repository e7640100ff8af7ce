// Naiad-ROC register map

package nd_reg_pkg;

  import nd_pkg::*;

  typedef logic [RegAddrWidth-1:0] nd_reg_addr_t;

  // Global registers
  localparam nd_reg_addr_t RegChipInfo = 7'h00;
  localparam nd_reg_addr_t RegTrigLatency = 7'h01;
  localparam nd_reg_addr_t RegTrigWindow = 7'h02;
  localparam nd_reg_addr_t RegTrigControl = 7'h03;
  localparam nd_reg_addr_t RegOutputMode = 7'h04;
  localparam nd_reg_addr_t RegStreamEvents = 7'h05;
  localparam nd_reg_addr_t RegServiceRatio = 7'h06;
  localparam nd_reg_addr_t RegBuildTimeout = 7'h07;
  localparam nd_reg_addr_t RegResyncBound = 7'h08;
  localparam nd_reg_addr_t RegColEnable0 = 7'h09;
  localparam nd_reg_addr_t RegColEnable1 = 7'h0A;
  localparam nd_reg_addr_t RegColEnable2 = 7'h0B;
  localparam nd_reg_addr_t RegColEnable3 = 7'h0C;
  localparam nd_reg_addr_t RegCalControl = 7'h0D;
  localparam nd_reg_addr_t RegInjectRowMask = 7'h0E;
  localparam nd_reg_addr_t RegInjectColMask = 7'h0F;
  localparam nd_reg_addr_t RegPixRow = 7'h10;
  localparam nd_reg_addr_t RegPixPair = 7'h11;
  localparam nd_reg_addr_t RegPixWrite = 7'h12;
  localparam nd_reg_addr_t RegPixRead = 7'h13;
  localparam nd_reg_addr_t RegCoreSelect = 7'h14;
  localparam nd_reg_addr_t RegCoreRead = 7'h15;
  localparam nd_reg_addr_t RegMonControl = 7'h16;
  localparam nd_reg_addr_t RegStatus = 7'h17;
  localparam nd_reg_addr_t RegMergeControl = 7'h18;
  localparam nd_reg_addr_t RegDataPace = 7'h19;

  // Monitor counters: low half at RegMonitorBase + 2k, high half at + 2k + 1
  localparam nd_reg_addr_t RegMonitorBase = 7'h40;
  // Counter 32 would need address 0x80, past the 7-bit address of a command,
  // so its halves sit just below the base instead
  localparam nd_reg_addr_t RegMonitor32 = 7'h3E;

  // STATUS bits
  localparam int unsigned StatusSettlingBit = 6;
  localparam int unsigned StatusAlignedBit = 7;
  localparam int unsigned StatusLaneCodeLowBit = 8;
  localparam int unsigned StatusInputLockLowBit = 10;
  localparam int unsigned StatusForwardingLowBit = 13;

  // Reset values
  localparam logic [RegDataWidth-1:0] ChipRevision = 16'h0100;
  localparam logic [LatencyWidth-1:0] ResetLatency = 10'd500;
  localparam logic [WindowWidth-1:0] ResetWindowCode = 2'd0;
  localparam logic [StreamEventsWidth-1:0] ResetStreamEvents = 8'd16;
  localparam logic [ServiceRatioWidth-1:0] ResetServiceRatio = 8'd50;
  localparam logic [BuildTimeoutWidth-1:0] ResetBuildTimeout = 16'd4095;
  localparam logic [ResyncBoundWidth-1:0] ResetResyncBound = 16'd1024;
  localparam logic [InjectMaskWidth-1:0] ResetInjectMask = 8'hFF;
  localparam logic [InjectWidthWidth-1:0] ResetInjectWidth = 4'd1;
  localparam nd_merge_control_t ResetMergeControl = '0;
  localparam logic [DataPaceWidth-1:0] ResetDataPace = 4'd0;

  localparam nd_out_mode_t ResetOutputMode = '{
      source_field: 1'b0,
      fine_time: 1'b0,
      lanes: Lanes1,
      l1id_enable: 1'b1,
      bcid_enable: 1'b1,
      prefix_table: 3'd0,
      tot_off: 1'b0,
      raw_map: 1'b0
  };

  localparam int unsigned NumColumnsMax = 50;

  // Register values as the units see them (voted copies)
  typedef struct packed {
    logic [LatencyWidth-1:0] latency;
    logic [WindowWidth-1:0] window_code;
    logic self_trigger;
    nd_out_mode_t out_mode;
    logic [StreamEventsWidth-1:0] stream_events;
    logic [ServiceRatioWidth-1:0] service_ratio;
    logic [BuildTimeoutWidth-1:0] build_timeout;
    logic [ResyncBoundWidth-1:0] resync_bound;
    logic [NumColumnsMax-1:0] column_enable;
    logic [InjectWidthWidth-1:0] inject_width;
    logic inject_step;
    logic [FinePhaseWidth-1:0] inject_fine_phase;
    logic [InjectMaskWidth-1:0] inject_row_mask;
    logic [InjectMaskWidth-1:0] inject_col_mask;
    nd_merge_control_t merge_control;
    logic [DataPaceWidth-1:0] data_pace;
  } nd_config_t;

endpackage
