`include "nd_assert.svh"

// Periphery of the chip
//
// Commands come in through the decoder and drive the trigger unit, the
// calibration unit and the registers. The trigger unit times the matrix with
// its broadcast word, which runs with the crossing strobe and column enables to
// every column foot through equal-depth hops along the periphery. The reset
// release takes the same hops, and the crossing sums of the columns come back
// through an equal-depth tree. Selected hits come up the column links into the
// end-of-column buffers beside the event builder, and pass through the
// builder, the hit-map encoder, the stream packer and the payload buffer to
// the lane framer. The frames of other chips come in on the input lanes, and
// each input's receiver hands their payloads to the lane framer and their
// readbacks to the readback queue.

module nd_periphery
  import nd_pkg::*;
  import nd_reg_pkg::*;
#(
    parameter int unsigned NUM_COLUMNS   = 50,
    parameter int unsigned NUM_CORE_ROWS = 48
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [ChipIdWidth-1:0] chip_id_i,

    // Commands
    input logic [SymbolWidth-1:0] cmd_symbol_i,
    input logic                   cmd_valid_i,
    input logic                   cmd_lock_i,

    // Lanes
    output logic [NumLanes-1:0][FrameWidth-1:0] lane_frame_o,
    output logic [NumLanes-1:0]                 lane_valid_o,
    input  logic [NumLanes-1:0]                 lane_ready_i,

    // Input lanes
    input logic [NumInputs-1:0][FrameWidth-1:0] merge_frame_i,
    input logic [NumInputs-1:0]                 merge_valid_i,
    input logic [NumInputs-1:0]                 merge_lock_i,

    // Reset release
    output logic                   unit_rst_no,
    output logic                   lanes_on_o,
    output logic [NUM_COLUMNS-1:0] column_rst_no,

    // Matrix
    output logic           [NUM_COLUMNS-1:0]                          column_stb_o,
    output nd_bcast_t      [NUM_COLUMNS-1:0]                          column_bcast_o,
    output logic           [NUM_COLUMNS-1:0]                          column_enable_o,
    input  logic           [NUM_COLUMNS-1:0]                          link_valid_i,
    input  nd_chain_item_t [NUM_COLUMNS-1:0]                          link_item_i,
    output logic           [NUM_COLUMNS-1:0]                          link_credit_o,
    input  logic           [NUM_COLUMNS-1:0]                          sum_valid_i,
    input  logic           [NUM_COLUMNS-1:0][         StampWidth-1:0] sum_stamp_i,
    input  logic           [NUM_COLUMNS-1:0]                          sum_hitor_i,
    input  logic           [NUM_COLUMNS-1:0][     ColumnSumWidth-1:0] sum_stored_i,
    input  logic           [NUM_COLUMNS-1:0][     ColumnSumWidth-1:0] sum_lost_i,
    input  logic           [NUM_COLUMNS-1:0][ ColumnDropSumWidth-1:0] sum_hits_dropped_i,
    input  logic           [NUM_COLUMNS-1:0][ColumnReadDropWidth-1:0] sum_dropped_i
);

  localparam int unsigned IncrementWidth =
      (HitDropSumWidth > HitSumWidth) ? HitDropSumWidth : HitSumWidth;
  // A receiver discards up to its held payloads and the arriving one at once
  localparam int unsigned ForwardDiscardWidth = $clog2(ForwardDepth + 2);

  // Reset release
  // rst_ni is the synchronized reset. The release starts at a root register
  // at the middle, runs out to every column foot along the broadcast hops, and
  // the units in the middle take it after the same depth as the cores. Each
  // unit and each column link has its own last release register. The lanes
  // take a release pipe of their own as data, so that the outputs do not hang
  // on the reset tree. Every release register, and every register along the
  // floorplan hops, is cleared by rst_ni and only the root's clear is timed
  // within one cycle (see the layout's reset timing).
  logic release_root;
  logic rst_n;
  logic matrix_rst_n;
  logic decoder_rst_n;
  logic merge_rst_n;
  logic config_rst_n;
  logic calibration_rst_n;
  logic trigger_rst_n;
  logic launch_rst_n;
  logic builder_rst_n;
  logic encoder_rst_n;
  logic packer_rst_n;
  logic buffer_rst_n;
  logic framer_rst_n;
  logic monitor_rst_n;
  logic inputs_rst_n;
  logic [NUM_COLUMNS-1:0] link_rst_n;

  localparam int unsigned NumUnitReleases = 15;

  nd_release_pipe #(
      .DEPTH(1),
      .ROOT (1'b1)
  ) u_release_root (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .release_i(1'b1),
      .rst_no   (release_root)
  );

  nd_release_pipe #(
      .DEPTH (ResetDepth - 1),
      .COPIES(NumUnitReleases + NUM_COLUMNS)
  ) u_unit_release (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .release_i(release_root),
      .rst_no({
        rst_n,
        matrix_rst_n,
        decoder_rst_n,
        merge_rst_n,
        config_rst_n,
        calibration_rst_n,
        trigger_rst_n,
        launch_rst_n,
        builder_rst_n,
        encoder_rst_n,
        packer_rst_n,
        buffer_rst_n,
        framer_rst_n,
        monitor_rst_n,
        inputs_rst_n,
        link_rst_n
      })
  );

  nd_release_pipe #(
      .DEPTH(ResetDepth - 1)
  ) u_lane_release (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .release_i(release_root),
      .rst_no   (lanes_on_o)
  );

  nd_floor_release #(
      .NUM_COLUMNS(NUM_COLUMNS),
      .DEPTH      (PeripheryHops - 1)
  ) u_column_release (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .release_i(release_root),
      .rst_no   (column_rst_no)
  );

  assign unit_rst_no = matrix_rst_n;

  // Command decoder
  logic symbol_stb;
  logic trig_valid;
  logic [CrossingsPerSymbol-1:0] trig_pattern;
  logic [SymbolTagWidth-1:0] trig_tag;
  logic bcr;
  logic ecr;
  logic reg_write;
  logic reg_read;
  logic [RegAddrWidth-1:0] reg_addr;
  logic [RegDataWidth-1:0] reg_wdata;
  logic cal;
  logic cal_digital;
  logic [CalDelayWidth-1:0] cal_delay;
  logic err_bad_check;
  logic err_broken;
  logic err_unexpected;
  logic err_lock_loss;

  nd_cmd_decoder u_cmd_decoder (
      .clk_i           (clk_i),
      .rst_ni          (decoder_rst_n),
      .symbol_i        (cmd_symbol_i),
      .valid_i         (cmd_valid_i),
      .lock_i          (cmd_lock_i),
      .chip_id_i       (chip_id_i),
      .symbol_stb_o    (symbol_stb),
      .trig_valid_o    (trig_valid),
      .trig_pattern_o  (trig_pattern),
      .trig_tag_o      (trig_tag),
      .bcr_o           (bcr),
      .ecr_o           (ecr),
      .reg_write_o     (reg_write),
      .reg_read_o      (reg_read),
      .reg_addr_o      (reg_addr),
      .reg_wdata_o     (reg_wdata),
      .cal_o           (cal),
      .cal_digital_o   (cal_digital),
      .cal_delay_o     (cal_delay),
      .err_bad_check_o (err_bad_check),
      .err_broken_o    (err_broken),
      .err_unexpected_o(err_unexpected),
      .err_lock_loss_o (err_lock_loss)
  );

  // Column links
  logic [NUM_COLUMNS-1:0] eoc_valid;
  nd_chain_item_t [NUM_COLUMNS-1:0] eoc_item;
  logic [NUM_COLUMNS-1:0] eoc_pop;
  logic [NUM_COLUMNS-1:0] column_flushed;
  logic [NUM_COLUMNS-1:0][EocDropCountWidth-1:0] column_hits_dropped;
  logic [NUM_COLUMNS-1:0][EocCountWidth-1:0] column_reads_dropped;
  logic [NUM_COLUMNS-1:0] column_readback_valid;
  logic [NUM_COLUMNS-1:0] column_readback_ready;
  nd_chain_item_t [NUM_COLUMNS-1:0] column_readback_item;

  for (genvar column = 0; column < NUM_COLUMNS; column++) begin : gen_link
    nd_column_link #(
        .HOPS(nd_column_hops(column, NUM_COLUMNS))
    ) u_link (
        .clk_i           (clk_i),
        .rst_ni          (link_rst_n[column]),
        .pipe_rst_ni     (rst_ni),
        .link_valid_i    (link_valid_i[column]),
        .link_item_i     (link_item_i[column]),
        .link_credit_o   (link_credit_o[column]),
        .flushed_o       (column_flushed[column]),
        .hits_dropped_o  (column_hits_dropped[column]),
        .reads_dropped_o (column_reads_dropped[column]),
        .eoc_valid_o     (eoc_valid[column]),
        .eoc_item_o      (eoc_item[column]),
        .eoc_pop_i       (eoc_pop[column]),
        .readback_valid_o(column_readback_valid[column]),
        .readback_item_o (column_readback_item[column]),
        .readback_ready_i(column_readback_ready[column])
    );
  end

  // Hits and readbacks dropped at the far buffers
  // Resyncs are applied crossings apart and the links differ by a few
  // cycles, so at most one buffer discards in a cycle and an OR merges them.
  logic [EocDropCountWidth-1:0] eoc_hits_dropped_d, eoc_hits_dropped_q;
  logic [EocCountWidth-1:0] eoc_reads_dropped_d, eoc_reads_dropped_q;
  logic [NUM_COLUMNS-1:0] column_dropping;

  always_comb begin
    eoc_hits_dropped_d  = '0;
    eoc_reads_dropped_d = '0;
    for (int unsigned column = 0; column < NUM_COLUMNS; column++) begin
      eoc_hits_dropped_d |= column_hits_dropped[column];
      eoc_reads_dropped_d |= column_reads_dropped[column];
      column_dropping[column] = (column_hits_dropped[column] != '0)
          || (column_reads_dropped[column] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      eoc_hits_dropped_q  <= '0;
      eoc_reads_dropped_q <= '0;
    end else begin
      eoc_hits_dropped_q  <= eoc_hits_dropped_d;
      eoc_reads_dropped_q <= eoc_reads_dropped_d;
    end
  end

  `ND_ASSERT(one_buffer_dropping_a, $onehot0(column_dropping), clk_i, rst_n)

  // Readback merge
  logic readback_valid;
  nd_chain_item_t readback_item;
  logic [CoreColWidth-1:0] readback_column;
  logic readback_ready;

  nd_readback_merge #(
      .NUM_COLUMNS(NUM_COLUMNS)
  ) u_readback_merge (
      .clk_i       (clk_i),
      .rst_ni      (merge_rst_n),
      .in_valid_i  (column_readback_valid),
      .in_ready_o  (column_readback_ready),
      .in_item_i   (column_readback_item),
      .out_valid_o (readback_valid),
      .out_ready_i (readback_ready),
      .out_item_o  (readback_item),
      .out_column_o(readback_column)
  );

  // Registers
  nd_config_t config_q;
  logic timing_write;
  logic mask_reload;
  logic monitor_clear;
  logic cfg_op_valid;
  nd_bcast_op_t cfg_op;
  logic cfg_op_ready;
  logic [TagWidth:0] occupancy;
  logic settling;
  logic aligned;
  nd_lane_code_e active_lanes;
  logic [NumMonitorCountersMerge-1:0][MonitorWidth-1:0] monitor_values;
  logic [NumInputs-1:0] input_lock;
  logic [NumInputs-1:0] input_forwarding;
  logic [NumInputs-1:0] input_readback_valid;
  nd_readback_t [NumInputs-1:0] input_readback;
  logic [NumInputs-1:0] input_readback_ready;
  logic service_valid;
  nd_readback_t service_entry;
  logic [SourceWidth-1:0] service_origin;
  logic service_pop;
  logic tmr_corrected;
  logic queue_dropped;
  logic read_dropped;

  nd_config #(
      .NUM_COLUMNS  (NUM_COLUMNS),
      .NUM_CORE_ROWS(NUM_CORE_ROWS)
  ) u_config (
      .clk_i             (clk_i),
      .rst_ni            (config_rst_n),
      .chip_id_i         (chip_id_i),
      .reg_write_i       (reg_write),
      .reg_read_i        (reg_read),
      .reg_addr_i        (reg_addr),
      .reg_wdata_i       (reg_wdata),
      .config_o          (config_q),
      .timing_write_o    (timing_write),
      .mask_reload_o     (mask_reload),
      .monitor_clear_o   (monitor_clear),
      .op_valid_o        (cfg_op_valid),
      .op_o              (cfg_op),
      .op_ready_i        (cfg_op_ready),
      .matrix_valid_i    (readback_valid),
      .matrix_item_i     (readback_item),
      .matrix_column_i   (readback_column),
      .matrix_ready_o    (readback_ready),
      .occupancy_i       (occupancy),
      .settling_i        (settling),
      .aligned_i         (aligned),
      .active_lanes_i    (active_lanes),
      .monitor_i         (monitor_values),
      .input_lock_i      (input_lock),
      .input_forwarding_i(input_forwarding),
      .forward_valid_i   (input_readback_valid),
      .forward_entry_i   (input_readback),
      .forward_ready_o   (input_readback_ready),
      .readback_valid_o  (service_valid),
      .readback_o        (service_entry),
      .readback_origin_o (service_origin),
      .readback_pop_i    (service_pop),
      .tmr_corrected_o   (tmr_corrected),
      .readback_dropped_o(queue_dropped),
      .read_dropped_o    (read_dropped)
  );

  logic [NUM_COLUMNS-1:0] column_enable;

  assign column_enable = config_q.column_enable[NUM_COLUMNS-1:0];

  // Calibration
  logic crossing_stb;
  logic inject_req;
  nd_bcast_op_t inject_op;

  nd_calibration u_calibration (
      .clk_i         (clk_i),
      .rst_ni        (calibration_rst_n),
      .crossing_stb_i(crossing_stb),
      .cal_i         (cal),
      .cal_digital_i (cal_digital),
      .cal_delay_i   (cal_delay),
      .config_i      (config_q),
      .mask_reload_i (mask_reload),
      .inject_req_o  (inject_req),
      .inject_op_o   (inject_op)
  );

  // Trigger unit
  logic [NumTags-1:0] entry_valid;
  logic [NumTags-1:0] tag_closed;
  nd_trig_entry_t [NumTags-1:0] entries;
  logic emit;
  logic [TagWidth-1:0] emit_tag;
  logic release_entry;
  logic [TagWidth-1:0] release_tag;
  logic marker_pending;
  nd_marker_t marker;
  logic marker_take;
  logic resync_req;
  logic [CoreColWidth-1:0] resync_column;
  logic [TagSeqWidth-1:0] resync_tag;
  logic resync_ack;
  logic [StampWidth-1:0] stamp;
  logic [MonitorStepWidth-1:0] trig_received;
  logic [MonitorStepWidth-1:0] trig_accepted;
  logic [MonitorStepWidth-1:0] rejected_full;
  logic [MonitorStepWidth-1:0] rejected_settling;
  logic [MonitorStepWidth-1:0] self_triggers;
  logic [MonitorStepWidth-1:0] ignored_triggers;
  nd_bcast_t bcast;
  logic hitor_valid;
  logic hitor;
  logic [StampWidth-1:0] hitor_stamp;

  nd_trigger_unit #(
      .MATRIX_DELAY(BcastDepth - 1)
  ) u_trigger_unit (
      .clk_i              (clk_i),
      .rst_ni             (trigger_rst_n),
      .symbol_stb_i       (symbol_stb),
      .trig_valid_i       (trig_valid),
      .trig_pattern_i     (trig_pattern),
      .trig_tag_i         (trig_tag),
      .bcr_i              (bcr),
      .ecr_i              (ecr),
      .config_i           (config_q),
      .timing_write_i     (timing_write),
      .crossing_stb_o     (crossing_stb),
      .stamp_o            (stamp),
      .aligned_o          (aligned),
      .bcast_o            (bcast),
      .hitor_valid_i      (hitor_valid),
      .hitor_i            (hitor),
      .hitor_stamp_i      (hitor_stamp),
      .inject_req_i       (inject_req),
      .inject_op_i        (inject_op),
      .cfg_op_valid_i     (cfg_op_valid),
      .cfg_op_i           (cfg_op),
      .cfg_op_ready_o     (cfg_op_ready),
      .resync_req_i       (resync_req),
      .resync_column_i    (resync_column),
      .resync_tag_i       (resync_tag),
      .resync_ack_o       (resync_ack),
      .entry_valid_o      (entry_valid),
      .tag_closed_o       (tag_closed),
      .entries_o          (entries),
      .emit_i             (emit),
      .emit_tag_i         (emit_tag),
      .release_i          (release_entry),
      .release_tag_i      (release_tag),
      .marker_pending_o   (marker_pending),
      .marker_o           (marker),
      .marker_take_i      (marker_take),
      .occupancy_o        (occupancy),
      .settling_o         (settling),
      .trig_received_o    (trig_received),
      .trig_accepted_o    (trig_accepted),
      .rejected_full_o    (rejected_full),
      .rejected_settling_o(rejected_settling),
      .self_trigger_o     (self_triggers),
      .ignored_o          (ignored_triggers)
  );

  // Broadcast along the periphery
  // The word leaves the trigger unit with the strobe delayed to match it, and
  // the enables are sampled at the same strobe, so all three arrive together.
  typedef struct packed {
    logic stb;
    nd_bcast_t word;
  } feed_t;

  logic launch_stb_q;
  logic [NUM_COLUMNS-1:0] launch_enable_q;
  feed_t [NUM_COLUMNS-1:0] column_feed;

  always_ff @(posedge clk_i or negedge launch_rst_n) begin
    if (!launch_rst_n) begin
      launch_stb_q <= 1'b0;
      launch_enable_q <= '0;
    end else begin
      launch_stb_q <= crossing_stb;
      if (crossing_stb) begin
        launch_enable_q <= column_enable;
      end
    end
  end

  nd_floor_fanout #(
      .WIDTH      ($bits(feed_t)),
      .NUM_COLUMNS(NUM_COLUMNS),
      .DEPTH      (PeripheryHops)
  ) u_bcast_fanout (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({launch_stb_q, bcast}),
      .q_o   (column_feed)
  );

  for (genvar column = 0; column < NUM_COLUMNS; column++) begin : gen_column_feed
    assign column_stb_o[column]   = column_feed[column].stb;
    assign column_bcast_o[column] = column_feed[column].word;

    nd_pipe #(
        .WIDTH(1),
        .DEPTH(PeripheryHops)
    ) u_enable (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (launch_enable_q[column]),
        .q_o   (column_enable_o[column])
    );
  end

  // Crossing sums along the periphery
  // Every column gives its sums in the same cycle, so column 0 gives the valid
  // strobe and the stamp for all of them.
  localparam int unsigned NumSums = 4;
  localparam int unsigned NumFlags = 1;
  localparam int unsigned SumInWidth =
      (ColumnDropSumWidth > ColumnSumWidth) ? ColumnDropSumWidth : ColumnSumWidth;

  logic [NUM_COLUMNS-1:0][NumSums-1:0][SumInWidth-1:0] column_sums;
  logic [NUM_COLUMNS-1:0][NumFlags-1:0] column_flags;
  logic [NumSums-1:0][IncrementWidth-1:0] total_sums;
  logic [NumFlags-1:0] total_flags;
  logic hits_valid;
  logic [IncrementWidth-1:0] hits_stored;
  logic [IncrementWidth-1:0] hits_lost;
  logic [IncrementWidth-1:0] hits_dropped;
  logic [IncrementWidth-1:0] reads_dropped;

  for (genvar column = 0; column < NUM_COLUMNS; column++) begin : gen_column_sums
    assign column_sums[column][0] = SumInWidth'(sum_stored_i[column]);
    assign column_sums[column][1] = SumInWidth'(sum_lost_i[column]);
    assign column_sums[column][2] = sum_hits_dropped_i[column];
    assign column_sums[column][3] = SumInWidth'(sum_dropped_i[column]);
    assign column_flags[column]   = sum_hitor_i[column];
  end

  nd_floor_sum #(
      .NUM_COLUMNS(NUM_COLUMNS),
      .NUM_SUMS   (NumSums),
      .NUM_FLAGS  (NumFlags),
      .IN_WIDTH   (SumInWidth),
      .OUT_WIDTH  (IncrementWidth),
      .SIDE_LEVELS(SumSideLevels)
  ) u_sum_tree (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sums_i (column_sums),
      .flags_i(column_flags),
      .sums_o (total_sums),
      .flags_o(total_flags)
  );

  nd_pipe #(
      .WIDTH(1 + StampWidth),
      .DEPTH(SumPeripheryStages)
  ) u_sum_stamp (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({sum_valid_i[0], sum_stamp_i[0]}),
      .q_o   ({hits_valid, hitor_stamp})
  );

  // The other columns' copies of the valid strobe and stamp are equal
  logic unused_sum_copies;
  assign unused_sum_copies = ^{sum_valid_i, sum_stamp_i};

  assign hitor_valid = hits_valid;
  assign hitor = total_flags[0];

  // Sum counts
  // The sums take one more register on their way to the monitor counters, so
  // that they count 19 cycles after the crossing edge while the hit-OR reaches
  // the trigger unit at 18.
  logic [NumSums-1:0][IncrementWidth-1:0] count_sums_d;
  logic [NumSums-1:0][IncrementWidth-1:0] count_sums_q;

  assign count_sums_d = hits_valid ? total_sums : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_sums_q <= '0;
    end else begin
      count_sums_q <= count_sums_d;
    end
  end

  assign hits_stored = count_sums_q[0];
  assign hits_lost = count_sums_q[1];
  assign hits_dropped = count_sums_q[2];
  assign reads_dropped = count_sums_q[3];

  // Event builder
  logic build_valid;
  logic build_ready;
  nd_build_item_t build_item;
  logic [MonitorStepWidth-1:0] hits_out;
  logic column_timeout;
  logic column_resync;
  logic builder_stall;
  logic [MonitorStepWidth-1:0] late_discard;

  nd_event_builder #(
      .NUM_COLUMNS(NUM_COLUMNS)
  ) u_event_builder (
      .clk_i           (clk_i),
      .rst_ni          (builder_rst_n),
      .eoc_valid_i     (eoc_valid),
      .eoc_item_i      (eoc_item),
      .eoc_pop_o       (eoc_pop),
      .entry_valid_i   (entry_valid),
      .tag_closed_i    (tag_closed),
      .entries_i       (entries),
      .emit_o          (emit),
      .emit_tag_o      (emit_tag),
      .release_o       (release_entry),
      .release_tag_o   (release_tag),
      .marker_pending_i(marker_pending),
      .marker_i        (marker),
      .marker_take_o   (marker_take),
      .resync_req_o    (resync_req),
      .resync_column_o (resync_column),
      .resync_tag_o    (resync_tag),
      .resync_ack_i    (resync_ack),
      .flushed_i       (column_flushed),
      .column_enable_i (column_enable),
      .build_timeout_i (config_q.build_timeout),
      .resync_bound_i  (config_q.resync_bound),
      .out_valid_o     (build_valid),
      .out_ready_i     (build_ready),
      .out_item_o      (build_item),
      .hits_out_o      (hits_out),
      .timeout_o       (column_timeout),
      .resync_o        (column_resync),
      .stall_o         (builder_stall),
      .late_discard_o  (late_discard)
  );

  // Hit-map encoder
  logic field_valid;
  logic field_ready;
  nd_field_t field;

  nd_hitmap_encoder u_hitmap_encoder (
      .clk_i      (clk_i),
      .rst_ni     (encoder_rst_n),
      .in_valid_i (build_valid),
      .in_ready_o (build_ready),
      .in_item_i  (build_item),
      .mode_i     (config_q.out_mode),
      .out_valid_o(field_valid),
      .out_ready_i(field_ready),
      .out_field_o(field)
  );

  // Stream packer and payload buffer
  logic packed_valid;
  logic packed_ready;
  nd_payload_t packed_payload;
  logic buffer_empty;
  logic buffer_full;
  logic payload_valid;
  logic payload_ready;
  nd_payload_t payload;
  logic packer_idle;

  nd_stream_packer u_stream_packer (
      .clk_i          (clk_i),
      .rst_ni         (packer_rst_n),
      .in_valid_i     (field_valid),
      .in_ready_o     (field_ready),
      .in_field_i     (field),
      .stream_events_i(config_q.stream_events),
      .buffer_empty_i (buffer_empty),
      .out_valid_o    (packed_valid),
      .out_ready_i    (packed_ready),
      .out_payload_o  (packed_payload),
      .idle_o         (packer_idle)
  );

  nd_payload_buffer u_payload_buffer (
      .clk_i        (clk_i),
      .rst_ni       (buffer_rst_n),
      .in_valid_i   (packed_valid),
      .in_ready_o   (packed_ready),
      .in_payload_i (packed_payload),
      .out_valid_o  (payload_valid),
      .out_ready_i  (payload_ready),
      .out_payload_o(payload),
      .empty_o      (buffer_empty),
      .full_o       (buffer_full)
  );

  // Input lanes
  // The receivers leave reset with the other units, so no frame is taken
  // while the logic behind an input is in reset.
  logic active_source_field;
  logic [NumInputs-1:0] merge_enable;
  logic [NumInputs-1:0][LaneSelectWidth-1:0] merge_lane;
  logic [NumInputs-1:0] forward_valid;
  logic [NumInputs-1:0][PayloadWidth-1:0] forward_payload;
  logic [NumInputs-1:0][LaneSelectWidth-1:0] forward_lane;
  logic [NumInputs-1:0] forward_pop;
  logic [NumInputs-1:0][NumLanes-1:0] cut_valid;
  logic [NumInputs-1:0][NumLanes-1:0] cut_take;
  logic [NumInputs-1:0] input_readback_dropped;
  logic [NumInputs-1:0] forwarded;
  logic [NumInputs-1:0][ForwardDiscardWidth-1:0] forward_discards;
  logic [NumInputs-1:0] input_error;
  logic [NumInputs-1:0] input_lock_loss;

  for (genvar index = 0; index < NumInputs; index++) begin : gen_input
    logic [SourceWidth-1:0] readback_origin;

    nd_merge_rx #(
        .INPUT_INDEX(index)
    ) u_receiver (
        .clk_i             (clk_i),
        .rst_ni            (inputs_rst_n),
        .frame_i           (merge_frame_i[index]),
        .valid_i           (merge_valid_i[index]),
        .lock_i            (merge_lock_i[index]),
        .control_enable_i  (config_q.merge_control.inputs[index].enable),
        .control_lane_i    (config_q.merge_control.inputs[index].lane),
        .source_field_i    (active_source_field),
        .active_enable_o   (merge_enable[index]),
        .active_lane_o     (merge_lane[index]),
        .forward_valid_o   (forward_valid[index]),
        .forward_payload_o (forward_payload[index]),
        .forward_lane_o    (forward_lane[index]),
        .forward_pop_i     (forward_pop[index]),
        .cut_valid_o       (cut_valid[index]),
        .cut_take_i        (cut_take[index]),
        .readback_valid_o  (input_readback_valid[index]),
        .readback_o        (input_readback[index]),
        .readback_origin_o (readback_origin),
        .readback_ready_i  (input_readback_ready[index]),
        .readback_dropped_o(input_readback_dropped[index]),
        .forwarded_o       (forwarded[index]),
        .discards_o        (forward_discards[index]),
        .input_error_o     (input_error[index]),
        .lock_loss_o       (input_lock_loss[index]),
        .lock_o            (input_lock[index]),
        .forwarding_o      (input_forwarding[index])
    );

    // The queue writes the origin from the input's index
    `ND_ASSERT(readback_origin_a,
               input_readback_valid[index] |-> (readback_origin == SourceWidth'(index + 1)), clk_i,
               inputs_rst_n)
  end

  // Lanes
  // A new source field applies at once while the chip holds no event of its
  // own anywhere from the trigger table to the payload buffer.
  logic own_quiet;

  assign own_quiet = (occupancy == '0) && packer_idle && buffer_empty;

  nd_lane_framer u_lane_framer (
      .clk_i                (clk_i),
      .rst_ni               (framer_rst_n),
      .in_valid_i           (payload_valid),
      .in_ready_o           (payload_ready),
      .in_payload_i         (payload),
      .service_ratio_i      (config_q.service_ratio),
      .data_pace_i          (config_q.data_pace),
      .source_field_i       (config_q.out_mode.source_field),
      .own_quiet_i          (own_quiet),
      .readback_valid_i     (service_valid),
      .readback_i           (service_entry),
      .readback_origin_i    (service_origin),
      .readback_pop_o       (service_pop),
      .monitor_values_i     (monitor_values),
      .forward_valid_i      (forward_valid),
      .forward_payload_i    (forward_payload),
      .forward_lane_i       (forward_lane),
      .forward_pop_o        (forward_pop),
      .cut_valid_i          (cut_valid),
      .cut_take_o           (cut_take),
      .merge_enable_i       (merge_enable),
      .merge_lane_i         (merge_lane),
      .lane_frame_o         (lane_frame_o),
      .lane_valid_o         (lane_valid_o),
      .lane_ready_i         (lane_ready_i),
      .active_lanes_o       (active_lanes),
      .active_source_field_o(active_source_field)
  );

  // Monitor
  logic [NumMonitorCountersMerge-1:0][IncrementWidth-1:0] increments;
  logic [MonitorStepWidth-1:0] readbacks_dropped_here;

  // Every input may drop a readback in the same cycle as the queue
  always_comb begin
    readbacks_dropped_here = MonitorStepWidth'(queue_dropped);
    for (int unsigned index = 0; index < NumInputs; index++) begin
      readbacks_dropped_here += MonitorStepWidth'(input_readback_dropped[index]);
    end
  end

  always_comb begin
    increments = '0;
    increments[MonHitsOut] = IncrementWidth'(hits_out);
    increments[MonTriggersReceived] = IncrementWidth'(trig_received);
    increments[MonTriggersAccepted] = IncrementWidth'(trig_accepted);
    increments[MonRejectedFull] = IncrementWidth'(rejected_full);
    increments[MonRejectedSettling] = IncrementWidth'(rejected_settling);
    increments[MonHitsLost] = hits_lost;
    increments[MonColumnTimeouts] = IncrementWidth'(column_timeout);
    increments[MonColumnResyncs] = IncrementWidth'(column_resync);
    increments[MonBuilderStalls] = IncrementWidth'(builder_stall);
    increments[MonLaneStalls] = IncrementWidth'(buffer_full);
    increments[MonBadCheck] = IncrementWidth'(err_bad_check);
    increments[MonBrokenCommand] = IncrementWidth'(err_broken);
    increments[MonUnexpectedData] = IncrementWidth'(err_unexpected);
    increments[MonLockLoss] = IncrementWidth'(err_lock_loss);
    increments[MonTmrCorrections] = IncrementWidth'(tmr_corrected);
    increments[MonSelfTriggers] = IncrementWidth'(self_triggers);
    increments[MonIgnoredTriggers] = IncrementWidth'(ignored_triggers);
    increments[MonLateDiscards] = IncrementWidth'(late_discard);
    increments[MonHitsStored] = hits_stored;
    increments[MonReadbackDropped] = IncrementWidth'(readbacks_dropped_here) + reads_dropped
        + IncrementWidth'(read_dropped) + IncrementWidth'(eoc_reads_dropped_q);
    increments[MonHitsDropped] = hits_dropped + IncrementWidth'(eoc_hits_dropped_q);
    for (int unsigned index = 0; index < NumInputs; index++) begin
      increments[int'(MonForwarded0)+index] = IncrementWidth'(forwarded[index]);
      increments[int'(MonForwardDiscards0)+index] = IncrementWidth'(forward_discards[index]);
      increments[int'(MonInputErrors0)+index] = IncrementWidth'(input_error[index]);
      increments[int'(MonInputLockLoss0)+index] = IncrementWidth'(input_lock_loss[index]);
    end
  end

  nd_monitor #(
      .IncrementWidth(IncrementWidth),
      .NumCounters   (NumMonitorCountersMerge)
  ) u_monitor (
      .clk_i      (clk_i),
      .rst_ni     (monitor_rst_n),
      .clear_i    (monitor_clear),
      .increment_i(increments),
      .value_o    (monitor_values)
  );

  logic unused;
  assign unused = ^{stamp};

endmodule
