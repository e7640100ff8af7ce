// Receiver of one merge input lane. While the synchronized lock is high every
// frame is header checked and descrambled, and the frame after each lock rise
// only fills the descrambler. Data payloads go to the forward FIFO while the
// input forwards, readback frames go to the readback queue while MERGE_CONTROL
// enables the input, and idle and service frames keep the input's layout bit.
// The active enable and lane take the register's at each new-stream payload.

`include "nd_assert.svh"

module nd_merge_rx
  import nd_pkg::*;
#(
    parameter int unsigned INPUT_INDEX = 0,
    parameter int unsigned FORWARD_DEPTH = ForwardDepth,
    localparam int unsigned FlushCountWidth = $clog2(FORWARD_DEPTH + 1),
    localparam int unsigned DiscardCountWidth = $clog2(FORWARD_DEPTH + 2)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic         [       FrameWidth-1:0] frame_i,
    input  logic                                 valid_i,
    input  logic                                 lock_i,
    input  logic                                 control_enable_i,
    input  logic         [  LaneSelectWidth-1:0] control_lane_i,
    input  logic                                 source_field_i,
    output logic                                 active_enable_o,
    output logic         [  LaneSelectWidth-1:0] active_lane_o,
    output logic                                 forward_valid_o,
    output logic         [     PayloadWidth-1:0] forward_payload_o,
    output logic         [  LaneSelectWidth-1:0] forward_lane_o,
    input  logic                                 forward_pop_i,
    output logic         [         NumLanes-1:0] cut_valid_o,
    input  logic         [         NumLanes-1:0] cut_take_i,
    output logic                                 readback_valid_o,
    output nd_readback_t                         readback_o,
    output logic         [      SourceWidth-1:0] readback_origin_o,
    input  logic                                 readback_ready_i,
    output logic                                 readback_dropped_o,
    output logic                                 forwarded_o,
    output logic         [DiscardCountWidth-1:0] discards_o,
    output logic                                 input_error_o,
    output logic                                 lock_loss_o,
    output logic                                 lock_o,
    output logic                                 forwarding_o
);

  localparam logic [SourceWidth-1:0] Origin = SourceWidth'(INPUT_INDEX + 1);
  localparam int unsigned SourceHighBit = SourceLowBit + SourceWidth - 1;
  localparam int unsigned TypeLow = PayloadWidth - BlockTypeWidth;
  localparam int unsigned ReadbackSourceLow = TypeLow - ReadbackSourceWidth;
  localparam int unsigned ReadbackAddrLow = ReadbackSourceLow - ReadbackAddrWidth;

  if (INPUT_INDEX >= NumInputs) begin : gen_index_check
    $error("a merge input index must be below NumInputs");
  end

  // Lock
  logic lock_sync;
  logic lock_q;
  logic lock_prev_q;
  logic first_pending_q;

  nd_sync u_lock_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (lock_i),
      .q_o   (lock_sync)
  );

  // Input register
  // The frame after reset and after every lock rise only loads the descrambler.
  logic frame_seen_q;
  logic frame_used_q;
  logic [FrameWidth-1:0] frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= 1'b0;
      lock_prev_q <= 1'b0;
      first_pending_q <= 1'b1;
      frame_seen_q <= 1'b0;
      frame_used_q <= 1'b0;
    end else begin
      lock_q <= lock_sync;
      lock_prev_q <= lock_q;
      frame_seen_q <= valid_i && lock_sync;
      frame_used_q <= valid_i && lock_sync && !first_pending_q;
      if (!lock_sync) begin
        first_pending_q <= 1'b1;
      end else if (valid_i) begin
        first_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i && lock_sync) begin
      frame_q <= frame_i;
    end
  end

  // Descrambler
  logic [ScramblerWidth-1:0] descrambler_d, descrambler_q;
  logic [PayloadWidth-1:0] payload;

  nd_merge_descrambler u_descrambler (
      .payload_i(frame_q[PayloadWidth-1:0]),
      .state_i  (descrambler_q),
      .payload_o(payload),
      .state_o  (descrambler_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      descrambler_q <= '1;
    end else if (frame_seen_q) begin
      descrambler_q <= descrambler_d;
    end
  end

  // Frame sorting
  logic [SyncWidth-1:0] sync;
  logic [BlockTypeWidth-1:0] block_type;
  logic is_data;
  logic is_control;
  logic is_idle;
  logic is_readback;
  logic is_monitor;
  logic is_cut;
  logic frame_error;
  logic lock_fall;

  assign sync = frame_q[FrameWidth-1:PayloadWidth];
  assign block_type = payload[PayloadWidth-1:TypeLow];
  assign is_data = frame_used_q && (sync == SyncData);
  assign is_control = frame_used_q && (sync == SyncControl);
  assign is_idle = is_control && (block_type == BlockIdle);
  assign is_readback = is_control && (block_type == BlockReadback);
  assign is_monitor = is_control && (block_type == BlockMonitor);
  assign is_cut = is_control && (block_type == BlockCut);
  assign frame_error = frame_used_q && !is_data && !is_idle && !is_readback && !is_monitor &&
      !is_cut;
  assign lock_fall = lock_prev_q && !lock_q;

  // Layout of the input
  logic layout_d, layout_q;

  always_comb begin
    layout_d = layout_q;
    if (lock_fall) begin
      layout_d = 1'b0;
    end else if (is_idle) begin
      layout_d = payload[IdleLayoutBit];
    end else if (is_monitor) begin
      layout_d = payload[MonitorLayoutBit];
    end else if (is_readback) begin
      layout_d = payload[ReadbackLayoutBit];
    end
  end

  // Shadowed control
  logic new_stream;
  logic enable_now;
  logic [LaneSelectWidth-1:0] lane_now;
  logic active_enable_q;
  logic [LaneSelectWidth-1:0] active_lane_q;

  assign new_stream = is_data && payload[NewStreamBit];
  assign enable_now = new_stream ? control_enable_i : active_enable_q;
  assign lane_now   = new_stream ? control_lane_i : active_lane_q;

  // Forwarding
  logic push_ready;
  logic source_clear;
  logic payload_fits;
  logic push;
  logic discard;
  logic stop;
  logic forwarding_d, forwarding_q;
  logic [PayloadWidth-1:0] push_payload;

  assign source_clear = (payload[SourceHighBit:SourceLowBit] == '0);
  assign payload_fits = enable_now && layout_q && source_field_i && source_clear && push_ready;
  assign push = is_data && payload_fits && (new_stream || forwarding_q);
  assign discard = is_data && enable_now && !push;
  assign push_payload = {payload[NewStreamBit], Origin, payload[SourceLowBit-1:0]};

  // A new-stream payload closes the stream before it, so only a payload inside
  // the stream, or a frame or lock event that is no payload, can cut it.
  always_comb begin
    forwarding_d = forwarding_q;
    stop = 1'b0;
    if (is_data) begin
      forwarding_d = push;
      stop = forwarding_q && !push && !new_stream;
    end else if (forwarding_q && (frame_error || !layout_d || lock_fall || !source_field_i)) begin
      forwarding_d = 1'b0;
      stop = 1'b1;
    end
  end

  logic [FlushCountWidth-1:0] flushed;

  nd_merge_forward #(
      .DEPTH(FORWARD_DEPTH)
  ) u_forward (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .push_i           (push),
      .push_payload_i   (push_payload),
      .push_lane_i      (lane_now),
      .push_ready_o     (push_ready),
      .stop_i           (stop),
      .flush_i          (!source_field_i),
      .flushed_o        (flushed),
      .forward_valid_o  (forward_valid_o),
      .forward_payload_o(forward_payload_o),
      .forward_lane_o   (forward_lane_o),
      .forward_pop_i    (forward_pop_i),
      .cut_valid_o      (cut_valid_o),
      .cut_take_i       (cut_take_i)
  );

  // Readback entry
  logic readback_arrival;
  logic readback_load;
  logic readback_valid_q;
  nd_readback_t readback_q;

  // Readbacks follow the register enable, so a secondary can be read before it sends data
  assign readback_arrival = is_readback && control_enable_i;
  assign readback_load = readback_arrival && (!readback_valid_q || readback_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readback_valid_q <= 1'b0;
    end else if (readback_load) begin
      readback_valid_q <= 1'b1;
    end else if (readback_ready_i) begin
      readback_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (readback_load) begin
      readback_q.source <= nd_readback_source_e'(payload[TypeLow-1:ReadbackSourceLow]);
      readback_q.address <= payload[ReadbackSourceLow-1:ReadbackAddrLow];
      readback_q.data <= payload[RegDataWidth-1:0];
    end
  end

  // State and events
  logic forwarded_q;
  logic [DiscardCountWidth-1:0] discards_d, discards_q;
  logic input_error_q;
  logic lock_loss_q;
  logic readback_dropped_q;

  always_comb begin
    discards_d = '0;
    discards_d[FlushCountWidth-1:0] = flushed;
    discards_d = discards_d + DiscardCountWidth'(discard);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layout_q <= 1'b0;
      active_enable_q <= 1'b0;
      active_lane_q <= '0;
      forwarding_q <= 1'b0;
      forwarded_q <= 1'b0;
      discards_q <= '0;
      input_error_q <= 1'b0;
      lock_loss_q <= 1'b0;
      readback_dropped_q <= 1'b0;
    end else begin
      layout_q <= layout_d;
      active_enable_q <= enable_now;
      active_lane_q <= lane_now;
      forwarding_q <= forwarding_d;
      forwarded_q <= forward_pop_i;
      discards_q <= discards_d;
      input_error_q <= frame_error;
      lock_loss_q <= lock_fall;
      readback_dropped_q <= readback_arrival && !readback_load;
    end
  end

  // Outputs
  assign active_enable_o = active_enable_q;
  assign active_lane_o = active_lane_q;
  assign readback_valid_o = readback_valid_q;
  assign readback_o = readback_q;
  assign readback_origin_o = Origin;
  assign readback_dropped_o = readback_dropped_q;
  assign forwarded_o = forwarded_q;
  assign discards_o = discards_q;
  assign input_error_o = input_error_q;
  assign lock_loss_o = lock_loss_q;
  assign lock_o = lock_sync;
  assign forwarding_o = forwarding_q;

  // Assertions
  `ND_ASSERT(used_only_locked_a, frame_used_q |-> lock_q, clk_i, rst_ni)
  `ND_ASSERT(start_at_new_stream_a, (push && !forwarding_q) |-> new_stream, clk_i, rst_ni)
  `ND_ASSERT(forward_needs_layout_a, push |-> (layout_q && source_field_i && enable_now), clk_i,
             rst_ni)
  `ND_ASSERT(no_push_when_full_a, push |-> push_ready, clk_i, rst_ni)
  `ND_ASSERT(forwarding_has_source_field_a, forwarding_q |-> $past(source_field_i), clk_i, rst_ni)
  `ND_ASSERT(readback_held_a,
             (readback_valid_o && !readback_ready_i) |=> (readback_valid_o && $stable(readback_o)),
             clk_i, rst_ni)
  `ND_ASSERT(pop_only_offered_a, forward_pop_i |-> forward_valid_o, clk_i, rst_ni)
  `ND_ASSERT(take_only_offered_a, (cut_take_i & ~cut_valid_o) == '0, clk_i, rst_ni)
  `ND_ASSERT(forward_held_a,
             (forward_valid_o && !forward_pop_i) |=> (!source_field_i || (forward_valid_o && $stable
             ({forward_payload_o, forward_lane_o}))), clk_i, rst_ni)
  `ND_ASSERT(forward_source_a,
             forward_valid_o |-> (forward_payload_o[SourceHighBit:SourceLowBit] == Origin), clk_i,
             rst_ni)
  `ND_ASSERT_KNOWN(inputs_known_a, {valid_i, control_enable_i, source_field_i}, clk_i, rst_ni)
  `ND_ASSERT_KNOWN(outputs_known_a, {forward_valid_o, cut_valid_o, readback_valid_o, discards_o,
                                     forwarded_o, input_error_o, lock_loss_o}, clk_i, rst_ni)
  `ND_ASSERT(readback_known_a, readback_valid_o |-> !$isunknown(readback_o), clk_i, rst_ni)
  `ND_COVER(start_c, push && !forwarding_q, clk_i, rst_ni)
  `ND_COVER(full_discard_c, is_data && forwarding_q && !push_ready, clk_i, rst_ni)
  `ND_COVER(cut_c, stop, clk_i, rst_ni)
  `ND_COVER(lane_move_c,
            new_stream && active_enable_q && (control_lane_i != active_lane_q) && forward_valid_o,
            clk_i, rst_ni)
  `ND_COVER(readback_dropped_c, readback_dropped_q, clk_i, rst_ni)
  `ND_COVER(flush_c, flushed != '0, clk_i, rst_ni)

endmodule
