`include "nd_assert.svh"

// Global registers, pixel and core access, and the readback queue
//
// Register writes and reads come from the command decoder one at a time. Every
// read-write register sits in a triplicated cell, so the units always see the
// voted value. Pixel and core accesses become broadcast operations, queued
// here until the trigger unit has a free broadcast word. A pixel or core read
// of a disabled column, or addressed outside the matrix, is dropped here and
// counted instead. Reads of every kind, and the readbacks that the input lanes
// forward from other chips, end up in one readback queue that the lane framer
// drains into service frames.

module nd_config
  import nd_pkg::*;
  import nd_reg_pkg::*;
#(
    parameter int unsigned NUM_COLUMNS   = MatrixCols / CoreSize,
    parameter int unsigned NUM_CORE_ROWS = MatrixRows / CoreSize
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [ChipIdWidth-1:0] chip_id_i,

    // Decoder
    input logic                    reg_write_i,
    input logic                    reg_read_i,
    input logic [RegAddrWidth-1:0] reg_addr_i,
    input logic [RegDataWidth-1:0] reg_wdata_i,

    // Register values
    output nd_config_t config_o,
    output logic       timing_write_o,
    output logic       mask_reload_o,
    output logic       monitor_clear_o,

    // Broadcast operations
    output logic         op_valid_o,
    output nd_bcast_op_t op_o,
    input  logic         op_ready_i,

    // Matrix readback
    input  logic                              matrix_valid_i,
    input  nd_chain_item_t                    matrix_item_i,
    input  logic           [CoreColWidth-1:0] matrix_column_i,
    output logic                              matrix_ready_o,

    // Status
    input logic          [                 TagWidth:0]                   occupancy_i,
    input logic                                                          settling_i,
    input logic                                                          aligned_i,
    input nd_lane_code_e                                                 active_lanes_i,
    input logic          [NumMonitorCountersMerge-1:0][MonitorWidth-1:0] monitor_i,
    input logic          [              NumInputs-1:0]                   input_lock_i,
    input logic          [              NumInputs-1:0]                   input_forwarding_i,

    // Readback queue
    input  logic         [  NumInputs-1:0] forward_valid_i,
    input  nd_readback_t [  NumInputs-1:0] forward_entry_i,
    output logic         [  NumInputs-1:0] forward_ready_o,
    output logic                           readback_valid_o,
    output nd_readback_t                   readback_o,
    output logic         [SourceWidth-1:0] readback_origin_o,
    input  logic                           readback_pop_i,

    // Monitor events
    output logic tmr_corrected_o,
    output logic readback_dropped_o,
    output logic read_dropped_o
);

  if (NUM_COLUMNS == 0 || NUM_COLUMNS > NumColumnsMax || NUM_CORE_ROWS == 0
      || NUM_CORE_ROWS > CoreRowsMax) begin : gen_size_check
    $error("nd_config: matrix size out of range");
  end

  localparam logic [CoreColWidth-1:0] ColumnEnd = CoreColWidth'(NUM_COLUMNS);
  localparam logic [CoreRowWidth:0] CoreRowEnd = (CoreRowWidth + 1)'(NUM_CORE_ROWS);
  localparam logic [PixelRowWidth:0] PixelRowEnd = (PixelRowWidth + 1)'(NUM_CORE_ROWS * CoreSize);
  localparam int unsigned OpQueueDepth = 4;
  localparam int unsigned ReadbackDepth = 16;
  localparam int unsigned NumTmr = 17;
  localparam int unsigned MonitorWindowCounters = (2 ** RegAddrWidth - int'(RegMonitorBase)) / 2;
  localparam int unsigned MonitorWindowWidth = $clog2(MonitorWindowCounters);

  // Triplicated registers
  logic [LatencyWidth-1:0] latency_q;
  logic [WindowWidth-1:0] window_q;
  logic trig_control_q;
  logic [OutputModeWidth-1:0] output_mode_q;
  logic [StreamEventsWidth-1:0] stream_events_q;
  logic [ServiceRatioWidth-1:0] service_ratio_q;
  logic [BuildTimeoutWidth-1:0] build_timeout_q;
  logic [ResyncBoundWidth-1:0] resync_bound_q;
  logic [NumColumnsMax-1:0] column_enable_q;
  logic [CalControlWidth-1:0] cal_control_q;
  logic [InjectMaskWidth-1:0] row_mask_q;
  logic [InjectMaskWidth-1:0] col_mask_q;
  logic [PixelRowWidth-1:0] pix_row_q;
  logic [PairColWidth:0] pix_pair_q;
  logic [CoreSelectWidth-1:0] core_select_q;
  logic [MergeControlWidth-1:0] merge_control_q;
  logic [DataPaceWidth-1:0] data_pace_q;
  logic [NumTmr-1:0] corrected;

  logic write_latency;
  logic write_window;
  logic write_control;
  logic write_mode;
  logic write_events;
  logic write_ratio;
  logic write_timeout;
  logic write_bound;
  logic write_column;
  logic write_cal;
  logic write_row_mask;
  logic write_col_mask;
  logic write_pix_row;
  logic write_pix_pair;
  logic write_core_select;
  logic write_merge_control;
  logic write_data_pace;
  logic [NumColumnsMax-1:0] column_wdata;

  assign write_latency = reg_write_i && (reg_addr_i == RegTrigLatency);
  assign write_window = reg_write_i && (reg_addr_i == RegTrigWindow);
  assign write_control = reg_write_i && (reg_addr_i == RegTrigControl);
  assign write_mode = reg_write_i && (reg_addr_i == RegOutputMode);
  assign write_events = reg_write_i && (reg_addr_i == RegStreamEvents);
  assign write_ratio = reg_write_i && (reg_addr_i == RegServiceRatio);
  assign write_timeout = reg_write_i && (reg_addr_i == RegBuildTimeout);
  assign write_bound = reg_write_i && (reg_addr_i == RegResyncBound);
  assign write_cal = reg_write_i && (reg_addr_i == RegCalControl);
  assign write_row_mask = reg_write_i && (reg_addr_i == RegInjectRowMask);
  assign write_col_mask = reg_write_i && (reg_addr_i == RegInjectColMask);
  assign write_pix_row = reg_write_i && (reg_addr_i == RegPixRow);
  assign write_pix_pair = reg_write_i && (reg_addr_i == RegPixPair);
  assign write_core_select = reg_write_i && (reg_addr_i == RegCoreSelect);
  assign write_merge_control = reg_write_i && (reg_addr_i == RegMergeControl);
  assign write_data_pace = reg_write_i && (reg_addr_i == RegDataPace);
  assign write_column = reg_write_i && (reg_addr_i >= RegColEnable0)
                        && (reg_addr_i <= RegColEnable3);

  // Column enables are one register over four addresses
  always_comb begin
    column_wdata = column_enable_q;
    case (reg_addr_i)
      RegColEnable0: column_wdata[15:0] = reg_wdata_i;
      RegColEnable1: column_wdata[31:16] = reg_wdata_i;
      RegColEnable2: column_wdata[47:32] = reg_wdata_i;
      default: column_wdata[49:48] = reg_wdata_i[1:0];
    endcase
  end

  nd_tmr_reg #(
      .WIDTH      (LatencyWidth),
      .RESET_VALUE(ResetLatency)
  ) u_latency (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_i    (write_latency),
      .wdata_i    (reg_wdata_i[LatencyWidth-1:0]),
      .q_o        (latency_q),
      .corrected_o(corrected[0])
  );

  nd_tmr_reg #(
      .WIDTH      (WindowWidth),
      .RESET_VALUE(ResetWindowCode)
  ) u_window (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_i    (write_window),
      .wdata_i    (reg_wdata_i[WindowWidth-1:0]),
      .q_o        (window_q),
      .corrected_o(corrected[1])
  );

  nd_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_trig_control (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_i    (write_control),
      .wdata_i    (reg_wdata_i[0]),
      .q_o        (trig_control_q),
      .corrected_o(corrected[2])
  );

  nd_tmr_reg #(
      .WIDTH      (OutputModeWidth),
      .RESET_VALUE(ResetOutputMode)
  ) u_output_mode (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_i    (write_mode),
      .wdata_i    (reg_wdata_i[OutputModeWidth-1:0]),
      .q_o        (output_mode_q),
      .corrected_o(corrected[3])
  );

  nd_tmr_reg #(
      .WIDTH      (StreamEventsWidth),
      .RESET_VALUE(ResetStreamEvents)
  ) u_stream_events (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_i    (write_events),
      .wdata_i    (reg_wdata_i[StreamEventsWidth-1:0]),
      .q_o        (stream_events_q),
      .corrected_o(corrected[4])
  );

  nd_tmr_reg #(
      .WIDTH      (ServiceRatioWidth),
      .RESET_VALUE(ResetServiceRatio)
  ) u_service_ratio (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_i    (write_ratio),
      .wdata_i    (reg_wdata_i[ServiceRatioWidth-1:0]),
      .q_o        (service_ratio_q),
      .corrected_o(corrected[5])
  );

  nd_tmr_reg #(
      .WIDTH      (BuildTimeoutWidth),
      .RESET_VALUE(ResetBuildTimeout)
  ) u_build_timeout (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_i    (write_timeout),
      .wdata_i    (reg_wdata_i),
      .q_o        (build_timeout_q),
      .corrected_o(corrected[6])
  );

  nd_tmr_reg #(
      .WIDTH      (ResyncBoundWidth),
      .RESET_VALUE(ResetResyncBound)
  ) u_resync_bound (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_i    (write_bound),
      .wdata_i    (reg_wdata_i),
      .q_o        (resync_bound_q),
      .corrected_o(corrected[7])
  );

  nd_tmr_reg #(
      .WIDTH      (NumColumnsMax),
      .RESET_VALUE({NumColumnsMax{1'b1}})
  ) u_column_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_i    (write_column),
      .wdata_i    (column_wdata),
      .q_o        (column_enable_q),
      .corrected_o(corrected[8])
  );

  nd_tmr_reg #(
      .WIDTH      (CalControlWidth),
      .RESET_VALUE(CalControlWidth'(ResetInjectWidth))
  ) u_cal_control (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_i    (write_cal),
      .wdata_i    (reg_wdata_i[CalControlWidth-1:0]),
      .q_o        (cal_control_q),
      .corrected_o(corrected[9])
  );

  nd_tmr_reg #(
      .WIDTH      (InjectMaskWidth),
      .RESET_VALUE(ResetInjectMask)
  ) u_row_mask (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_i    (write_row_mask),
      .wdata_i    (reg_wdata_i[InjectMaskWidth-1:0]),
      .q_o        (row_mask_q),
      .corrected_o(corrected[10])
  );

  nd_tmr_reg #(
      .WIDTH      (InjectMaskWidth),
      .RESET_VALUE(ResetInjectMask)
  ) u_col_mask (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_i    (write_col_mask),
      .wdata_i    (reg_wdata_i[InjectMaskWidth-1:0]),
      .q_o        (col_mask_q),
      .corrected_o(corrected[11])
  );

  nd_tmr_reg #(
      .WIDTH      (PixelRowWidth),
      .RESET_VALUE('0)
  ) u_pix_row (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_i    (write_pix_row),
      .wdata_i    (reg_wdata_i[PixelRowWidth-1:0]),
      .q_o        (pix_row_q),
      .corrected_o(corrected[12])
  );

  nd_tmr_reg #(
      .WIDTH      (PairColWidth + 1),
      .RESET_VALUE('0)
  ) u_pix_pair (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_i    (write_pix_pair),
      .wdata_i    ({reg_wdata_i[15], reg_wdata_i[PairColWidth-1:0]}),
      .q_o        (pix_pair_q),
      .corrected_o(corrected[13])
  );

  nd_tmr_reg #(
      .WIDTH      (CoreSelectWidth),
      .RESET_VALUE('0)
  ) u_core_select (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_i    (write_core_select),
      .wdata_i    (reg_wdata_i[CoreSelectWidth-1:0]),
      .q_o        (core_select_q),
      .corrected_o(corrected[14])
  );

  nd_tmr_reg #(
      .WIDTH      (MergeControlWidth),
      .RESET_VALUE(ResetMergeControl)
  ) u_merge_control (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_i    (write_merge_control),
      .wdata_i    (reg_wdata_i[MergeControlWidth-1:0]),
      .q_o        (merge_control_q),
      .corrected_o(corrected[15])
  );

  nd_tmr_reg #(
      .WIDTH      (DataPaceWidth),
      .RESET_VALUE(ResetDataPace)
  ) u_data_pace (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_i    (write_data_pace),
      .wdata_i    (reg_wdata_i[DataPaceWidth-1:0]),
      .q_o        (data_pace_q),
      .corrected_o(corrected[16])
  );

  assign tmr_corrected_o = |corrected;

  // Values to the units
  logic [FinePhaseWidth-1:0] fine_phase;

  assign fine_phase = cal_control_q[CalControlWidth-1-:FinePhaseWidth];

  always_comb begin
    config_o = '0;
    config_o.latency = latency_q;
    config_o.window_code = window_q;
    config_o.self_trigger = trig_control_q;
    config_o.out_mode = nd_out_mode_t'(output_mode_q);
    if (output_mode_q[8:7] == 2'd3) begin
      config_o.out_mode.lanes = Lanes4;
    end
    config_o.stream_events = (stream_events_q == '0) ? 8'd1 : stream_events_q;
    config_o.service_ratio = (service_ratio_q == 8'd1) ? 8'd2 : service_ratio_q;
    config_o.build_timeout = build_timeout_q;
    config_o.resync_bound = resync_bound_q;
    config_o.column_enable = column_enable_q;
    config_o.inject_width = (cal_control_q[InjectWidthWidth-1:0] == '0) ? InjectWidthWidth'(1) : cal_control_q[InjectWidthWidth-1:0];
    config_o.inject_step = cal_control_q[InjectWidthWidth];
    config_o.inject_fine_phase = (fine_phase > FinePhaseWidth'(FinePhaseMax)) ?
        FinePhaseWidth'(FinePhaseMax) : fine_phase;
    config_o.inject_row_mask = row_mask_q;
    config_o.inject_col_mask = col_mask_q;
    config_o.merge_control = nd_merge_control_t'(merge_control_q);
    config_o.data_pace = data_pace_q;
  end

  assign timing_write_o  = write_latency || write_window;
  assign mask_reload_o   = write_row_mask || write_col_mask;
  assign monitor_clear_o = reg_write_i && (reg_addr_i == RegMonControl) && reg_wdata_i[0];

  // Broadcast operation queue
  logic op_push;
  logic op_request;
  logic op_read_sent;
  logic pixel_row_present;
  logic core_row_present;
  logic pixel_read_sent;
  logic core_read_sent;
  logic read_dropped_q;
  nd_bcast_op_t op_new;
  logic [CountSelectWidth-1:0] count_select;

  logic [CoreColsMax-1:0] column_present_enabled;

  assign count_select = (reg_wdata_i[CountSelectWidth-1:0] > CountSelectWidth'(CountDropped)) ?
      CountSelectWidth'(CountDropped) : reg_wdata_i[CountSelectWidth-1:0];

  always_comb begin
    op_new = '0;
    op_new.column = pix_pair_q[PairColWidth-1:PairInCoreWidth];
    op_new.row = pix_row_q;
    op_new.pair = pix_pair_q[PairInCoreWidth-1:0];
    op_new.all_rows = pix_pair_q[PairColWidth];
    op_new.data = reg_wdata_i;
    op_request = 1'b0;
    op_read_sent = 1'b1;
    if (reg_write_i && (reg_addr_i == RegPixWrite)) begin
      op_new.op  = BcastPixWrite;
      op_request = 1'b1;
    end else if (reg_write_i && (reg_addr_i == RegPixRead)) begin
      op_new.op = BcastPixRead;
      op_new.all_rows = 1'b0;
      op_request = 1'b1;
      op_read_sent = pixel_read_sent;
    end else if (reg_write_i && (reg_addr_i == RegCoreRead)) begin
      op_new.op = BcastCountRead;
      op_new.column = core_select_q[CoreColWidth-1:0];
      op_new.row = PixelRowWidth'(core_select_q[CoreSelectWidth-1:CoreColWidth]);
      op_new.pair = '0;
      op_new.all_rows = 1'b0;
      op_new.data = RegDataWidth'(count_select);
      op_request = 1'b1;
      op_read_sent = core_read_sent;
    end
  end

  // Reads of a disabled column or outside the matrix
  // A reduced matrix still holds the enable bits of the columns it leaves out,
  // so they are cut off here, and columns past the last one count as disabled.
  // Both decisions come from the address registers alone, ahead of the
  // decoder's strobe.
  assign column_present_enabled = CoreColsMax'(column_enable_q[NUM_COLUMNS-1:0]);
  assign pixel_row_present = {1'b0, pix_row_q} < PixelRowEnd;
  assign core_row_present = {1'b0, core_select_q[CoreSelectWidth-1:CoreColWidth]} < CoreRowEnd;
  assign pixel_read_sent = pixel_row_present
      && column_present_enabled[pix_pair_q[PairColWidth-1:PairInCoreWidth]];
  assign core_read_sent = core_row_present
      && column_present_enabled[core_select_q[CoreColWidth-1:0]];
  assign op_push = op_request && op_read_sent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_dropped_q <= 1'b0;
    end else begin
      read_dropped_q <= op_request && !op_read_sent;
    end
  end

  assign read_dropped_o = read_dropped_q;

  logic op_queue_ready;
  logic [$clog2(OpQueueDepth+1)-1:0] op_count;

  nd_fifo #(
      .WIDTH($bits(nd_bcast_op_t)),
      .DEPTH(OpQueueDepth)
  ) u_op_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (op_push),
      .in_ready_o (op_queue_ready),
      .in_data_i  (op_new),
      .out_valid_o(op_valid_o),
      .out_ready_i(op_ready_i),
      .out_data_o (op_o),
      .count_o    (op_count)
  );

  // Commands arrive one per symbol period, far slower than the queue drains
  `ND_ASSERT(OpQueueNeverFull, op_push |-> op_queue_ready, clk_i, rst_ni)

  // Register read values
  logic [RegDataWidth-1:0] read_value;
  logic [RegDataWidth-1:0] monitor_high_d;
  logic [RegDataWidth-1:0] monitor_high_q;
  logic [MonitorWindowWidth-1:0] monitor_index;
  logic monitor_address;
  logic monitor_last;
  logic [2**MonitorWindowWidth-1:0][MonitorWidth-1:0] monitor_padded;
  logic [MonitorWidth-1:0] monitor_value;

  // Counters from the base up to the top of the address space, and the last
  // counter below the base, as no address above 0x7F exists
  if (NumMonitorCountersMerge != MonitorWindowCounters + 1) begin : gen_monitor_check
    $error("nd_config: monitor counters do not fit the register window");
  end

  // Pad to a power of two, so no index reads past the end
  always_comb begin
    monitor_padded = '0;
    monitor_padded[MonitorWindowCounters-1:0] = monitor_i[MonitorWindowCounters-1:0];
  end

  assign monitor_last = {reg_addr_i[RegAddrWidth-1:1], 1'b0} == RegMonitor32;
  assign monitor_address = (reg_addr_i >= RegMonitorBase) || monitor_last;
  assign monitor_index = MonitorWindowWidth'((reg_addr_i - RegMonitorBase) >> 1);
  assign monitor_value = monitor_last ? monitor_i[NumMonitorCountersMerge-1] :
      monitor_padded[monitor_index];

  always_comb begin
    read_value = '0;
    monitor_high_d = monitor_high_q;
    case (reg_addr_i)
      RegChipInfo: read_value = {ChipRevision[15:8], 5'd0, chip_id_i};
      RegTrigLatency: read_value = RegDataWidth'(latency_q);
      RegTrigWindow: read_value = RegDataWidth'(window_q);
      RegTrigControl: read_value = RegDataWidth'(trig_control_q);
      RegOutputMode: read_value = RegDataWidth'(output_mode_q);
      RegStreamEvents: read_value = RegDataWidth'(stream_events_q);
      RegServiceRatio: read_value = RegDataWidth'(service_ratio_q);
      RegBuildTimeout: read_value = build_timeout_q;
      RegResyncBound: read_value = resync_bound_q;
      RegColEnable0: read_value = column_enable_q[15:0];
      RegColEnable1: read_value = column_enable_q[31:16];
      RegColEnable2: read_value = column_enable_q[47:32];
      RegColEnable3: read_value = RegDataWidth'(column_enable_q[49:48]);
      RegCalControl: read_value = RegDataWidth'(cal_control_q);
      RegInjectRowMask: read_value = RegDataWidth'(row_mask_q);
      RegInjectColMask: read_value = RegDataWidth'(col_mask_q);
      RegPixRow: read_value = RegDataWidth'(pix_row_q);
      RegPixPair: read_value = {pix_pair_q[PairColWidth], 7'd0, pix_pair_q[PairColWidth-1:0]};
      RegCoreSelect: read_value = RegDataWidth'(core_select_q);
      RegMergeControl: read_value = RegDataWidth'(merge_control_q);
      RegDataPace: read_value = RegDataWidth'(data_pace_q);
      RegStatus:
      read_value = {
        input_forwarding_i, input_lock_i, active_lanes_i, aligned_i, settling_i, occupancy_i
      };
      default: begin
        if (monitor_address) begin
          if (!reg_addr_i[0]) begin
            read_value = monitor_value[15:0];
            monitor_high_d = monitor_value[31:16];
          end else begin
            read_value = monitor_high_q;
          end
        end
      end
    endcase
    if (!reg_read_i) begin
      monitor_high_d = monitor_high_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      monitor_high_q <= '0;
    end else begin
      monitor_high_q <= monitor_high_d;
    end
  end

  // Readback entries from the matrix
  nd_readback_t matrix_entry;
  logic [PixelRowWidth-1:0] pixel_row;

  assign pixel_row = {matrix_item_i.core_row, matrix_item_i.region[3:2], matrix_item_i.tag[2]};

  always_comb begin
    matrix_entry = '0;
    matrix_entry.data = matrix_item_i.tot;
    case (nd_readback_kind_e'(matrix_item_i.tag[1:0]))
      ReadbackStored: begin
        matrix_entry.source  = SourceStored;
        matrix_entry.address = ReadbackAddrWidth'({matrix_column_i, matrix_item_i.core_row});
      end
      ReadbackLost: begin
        matrix_entry.source  = SourceLost;
        matrix_entry.address = ReadbackAddrWidth'({matrix_column_i, matrix_item_i.core_row});
      end
      ReadbackDropped: begin
        matrix_entry.source  = SourceDropped;
        matrix_entry.address = ReadbackAddrWidth'({matrix_column_i, matrix_item_i.core_row});
      end
      default: begin
        matrix_entry.source = SourcePixel;
        matrix_entry.address = ReadbackAddrWidth'({
          pixel_row, matrix_column_i, matrix_item_i.region[1:0]
        });
      end
    endcase
  end

  // Readback queue
  nd_readback_t register_entry;

  always_comb begin
    register_entry = '0;
    register_entry.source = SourceRegister;
    register_entry.address = ReadbackAddrWidth'(reg_addr_i);
    register_entry.data = read_value;
  end

  nd_readback_queue #(
      .DEPTH(ReadbackDepth)
  ) u_readback_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .register_valid_i(reg_read_i),
      .register_entry_i(register_entry),
      .matrix_valid_i  (matrix_valid_i),
      .matrix_entry_i  (matrix_entry),
      .matrix_ready_o  (matrix_ready_o),
      .forward_valid_i (forward_valid_i),
      .forward_entry_i (forward_entry_i),
      .forward_ready_o (forward_ready_o),
      .out_valid_o     (readback_valid_o),
      .out_entry_o     (readback_o),
      .out_origin_o    (readback_origin_o),
      .out_pop_i       (readback_pop_i),
      .dropped_o       (readback_dropped_o)
  );

  logic unused;
  assign unused = ^{op_count, matrix_item_i.kind, matrix_item_i.stamp_low, matrix_item_i.fine};

  `ND_ASSERT_KNOWN(RegWriteKnown, reg_write_i, clk_i, rst_ni)
  `ND_ASSERT(OneAccessPerCycle, !(reg_write_i && reg_read_i), clk_i, rst_ni)
  `ND_ASSERT(FinePhaseInWindow, config_o.inject_fine_phase <= FinePhaseWidth'(FinePhaseMax), clk_i,
             rst_ni)
  `ND_ASSERT(DroppedReadCountedOnce, read_dropped_o |=> !read_dropped_o, clk_i, rst_ni)
  `ND_ASSERT(
      ReadColumnInside,
      op_valid_o && (op_o.op inside {BcastPixRead, BcastCountRead}) |-> op_o.column < ColumnEnd,
      clk_i, rst_ni)
  `ND_ASSERT(PixelReadRowInside,
             op_valid_o && (op_o.op == BcastPixRead) |-> {1'b0, op_o.row} < PixelRowEnd, clk_i,
             rst_ni)
  `ND_ASSERT(CountReadRowInside,
             op_valid_o && (op_o.op == BcastCountRead) |-> op_o.row < PixelRowWidth'(CoreRowEnd),
             clk_i, rst_ni)
  `ND_COVER(DisabledReadDropped, read_dropped_o, clk_i, rst_ni)

endmodule
