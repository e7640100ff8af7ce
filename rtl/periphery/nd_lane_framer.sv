// Lane framer: deals stream payloads round robin over the active lanes and
// turns them into scrambled 64b/66b frames. Payloads pass a two-entry input
// FIFO and are dealt one a cycle into small per-lane FIFOs, each lane pulling
// from its own FIFO when the serializer takes a frame, and payloads forwarded
// from the merge inputs go straight to the lane they are mapped to. A stream
// with a new lane count or source field waits at the input until every
// earlier payload has been sent, and service frames share one readback queue
// and one monitor rotation.

`include "nd_assert.svh"

module nd_lane_framer
  import nd_pkg::*;
(
    input  logic                                                             clk_i,
    input  logic                                                             rst_ni,
    input  logic                                                             in_valid_i,
    output logic                                                             in_ready_o,
    input  nd_payload_t                                                      in_payload_i,
    input  logic          [      ServiceRatioWidth-1:0]                      service_ratio_i,
    input  logic          [          DataPaceWidth-1:0]                      data_pace_i,
    input  logic                                                             source_field_i,
    input  logic                                                             own_quiet_i,
    input  logic                                                             readback_valid_i,
    input  nd_readback_t                                                     readback_i,
    input  logic          [            SourceWidth-1:0]                      readback_origin_i,
    output logic                                                             readback_pop_o,
    input  logic          [NumMonitorCountersMerge-1:0][   MonitorWidth-1:0] monitor_values_i,
    input  logic          [              NumInputs-1:0]                      forward_valid_i,
    input  logic          [              NumInputs-1:0][   PayloadWidth-1:0] forward_payload_i,
    input  logic          [              NumInputs-1:0][LaneSelectWidth-1:0] forward_lane_i,
    output logic          [              NumInputs-1:0]                      forward_pop_o,
    input  logic          [              NumInputs-1:0][       NumLanes-1:0] cut_valid_i,
    output logic          [              NumInputs-1:0][       NumLanes-1:0] cut_take_o,
    input  logic          [              NumInputs-1:0]                      merge_enable_i,
    input  logic          [              NumInputs-1:0][LaneSelectWidth-1:0] merge_lane_i,
    output logic          [               NumLanes-1:0][     FrameWidth-1:0] lane_frame_o,
    output logic          [               NumLanes-1:0]                      lane_valid_o,
    input  logic          [               NumLanes-1:0]                      lane_ready_i,
    output nd_lane_code_e                                                    active_lanes_o,
    output logic                                                             active_source_field_o
);

  localparam int unsigned InputDepth = 2;
  localparam int unsigned LaneDepth = 4;
  localparam int unsigned LaneIndexWidth = $clog2(NumLanes);
  localparam int unsigned InputCountWidth = $clog2(InputDepth + 1);
  localparam int unsigned LaneCountWidth = $clog2(LaneDepth + 1);
  localparam int unsigned QuietCycles = 16;
  localparam int unsigned QuietCountWidth = $clog2(QuietCycles + 1);
  localparam int unsigned MonitorIndexWidth = MonitorSelectWidthMerge;
  localparam logic [MonitorIndexWidth-1:0] LastOwnMonitor = MonitorIndexWidth'(NumMonitorCounters - 1);
  localparam logic [MonitorIndexWidth-1:0] LastMonitor = MonitorIndexWidth'(NumMonitorCountersMerge - 1);

  // Input stage
  logic head_valid;
  logic head_pop;
  nd_payload_t head;
  logic [InputCountWidth-1:0] input_count;

  nd_fifo #(
      .WIDTH($bits(nd_payload_t)),
      .DEPTH(InputDepth)
  ) u_input_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_payload_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (input_count)
  );

  // Dealing
  // A lane code or source field change waits until the lane FIFOs are empty
  // and no lane still offers a data frame, then the new stream starts on lane 0.
  nd_lane_code_e active_lanes_d, active_lanes_q;
  logic active_source_d, active_source_q;
  logic layout_change;
  logic [QuietCountWidth-1:0] quiet_count_d, quiet_count_q;
  logic quiet;
  logic quiet_apply;
  logic [LaneIndexWidth-1:0] deal_lane_d, deal_lane_q;
  logic [LaneIndexWidth-1:0] last_lane;
  logic [NumLanes-1:0] lane_room;
  logic [NumLanes-1:0] lane_push;
  logic [NumLanes-1:0] data_valid;
  logic [NumLanes-1:0] data_pop;
  logic [NumLanes-1:0] data_offered;
  logic [NumLanes-1:0][PayloadWidth-1:0] data;
  logic [NumLanes-1:0][LaneCountWidth-1:0] lane_count;
  logic lanes_drained;
  logic code_change;

  assign lanes_drained = (data_valid == '0) && (data_offered == '0);
  assign code_change = head.stream_start
      && ((head.lanes != active_lanes_q) || (head.source_field != active_source_q));
  // Source field without data
  // While the chip holds no data of its own, the register value is applied
  // directly, so a module can be set up before its first trigger. We wait for
  // a quiet time first, because the encoder may still hold the end of an event
  // whose trigger table entry has been released.
  assign quiet = own_quiet_i && !in_valid_i && !head_valid && lanes_drained;
  assign quiet_count_d = !quiet ? '0 :
      (quiet_count_q == QuietCountWidth'(QuietCycles)) ? quiet_count_q : quiet_count_q + 1'b1;
  assign quiet_apply = quiet && (quiet_count_q == QuietCountWidth'(QuietCycles))
      && (source_field_i != active_source_q);
  assign layout_change = quiet_apply
      || (head_pop && head.stream_start && (head.source_field != active_source_q));
  assign head_pop = head_valid && (!code_change || lanes_drained) && lane_room[deal_lane_q];
  assign last_lane = LaneIndexWidth'(nd_lane_count(head.lanes) - 1'b1);

  always_comb begin
    active_lanes_d = active_lanes_q;
    active_source_d = active_source_q;
    deal_lane_d = deal_lane_q;
    lane_push = '0;
    if (quiet_apply) begin
      active_source_d = source_field_i;
    end
    if (head_pop) begin
      active_lanes_d = head.lanes;
      active_source_d = head.source_field;
      deal_lane_d = (deal_lane_q == last_lane) ? '0 : deal_lane_q + 1'b1;
      lane_push[deal_lane_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_lanes_q <= Lanes1;
      active_source_q <= 1'b0;
      quiet_count_q <= '0;
      deal_lane_q <= '0;
    end else begin
      active_lanes_q <= active_lanes_d;
      active_source_q <= active_source_d;
      quiet_count_q <= quiet_count_d;
      deal_lane_q <= deal_lane_d;
    end
  end

  assign active_lanes_o = active_lanes_q;
  assign active_source_field_o = active_source_q;

  // Merge inputs by lane
  // A lane carries data when it is active in the current lane count or an
  // enabled input is mapped to it. Only such lanes send readback entries,
  // because the others may not be connected.
  logic [NumLanes-1:0][NumInputs-1:0] forward_request;
  logic [NumLanes-1:0][NumInputs-1:0] cut_request;
  logic [NumLanes-1:0][NumInputs-1:0] lane_forward_pop;
  logic [NumLanes-1:0][NumInputs-1:0] lane_cut_take;
  logic [NumLanes-1:0] counted_lanes;
  logic [NumLanes-1:0] carries_data;
  logic any_input_enabled;

  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      counted_lanes[lane] = (ActiveLaneCountWidth'(lane) < nd_lane_count(active_lanes_q));
      carries_data[lane]  = counted_lanes[lane];
      for (int unsigned input_index = 0; input_index < NumInputs; input_index++) begin
        forward_request[lane][input_index] = forward_valid_i[input_index]
            && (forward_lane_i[input_index] == LaneSelectWidth'(lane));
        cut_request[lane][input_index] = cut_valid_i[input_index][lane];
        if (merge_enable_i[input_index] && (merge_lane_i[input_index] == LaneSelectWidth'(lane))) begin
          carries_data[lane] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    forward_pop_o = '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      forward_pop_o = forward_pop_o | lane_forward_pop[lane];
      for (int unsigned input_index = 0; input_index < NumInputs; input_index++) begin
        cut_take_o[input_index][lane] = lane_cut_take[lane][input_index];
      end
    end
  end

  assign any_input_enabled = (merge_enable_i != '0);

  // Lane FIFOs
  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane_fifo
    nd_fifo #(
        .WIDTH(PayloadWidth),
        .DEPTH(LaneDepth)
    ) u_lane_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (lane_push[lane]),
        .in_ready_o (lane_room[lane]),
        .in_data_i  (head.data),
        .out_valid_o(data_valid[lane]),
        .out_ready_i(data_pop[lane]),
        .out_data_o (data[lane]),
        .count_o    (lane_count[lane])
    );
  end

  // Service arbitration
  // Among the lanes choosing a service frame in one cycle, the lowest lane
  // that carries data gets the readback entry and the others take monitor
  // counters in lane order, so the rotation may advance by up to four a cycle.
  // The rotation ends at counter 20 while no input is enabled and at 32 while
  // any is, decided as it passes counter 20.
  logic [NumLanes-1:0] service_due;
  logic [NumLanes-1:0] service_take;
  logic [NumLanes-1:0] readback_grant;
  logic [NumLanes-1:0] monitor_take;
  logic [NumLanes:0][MonitorIndexWidth-1:0] rotation;
  logic [NumLanes-1:0][LaneIndexWidth:0] monitor_offset;
  logic [LaneIndexWidth:0] monitor_total;
  logic [NumLanes-1:0][MonitorIndexWidth-1:0] monitor_index;
  logic [NumLanes-1:0][MonitorWidth-1:0] monitor_value;
  logic [NumLanes-1:0][MonitorWidth-1:0] candidate_value;
  logic [MonitorIndexWidth-1:0] monitor_next_d, monitor_next_q;

  assign service_take = lane_ready_i & service_due;

  always_comb begin
    readback_grant = '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (service_take[lane] && carries_data[lane] && readback_valid_i && (readback_grant == '0))
      begin
        readback_grant[lane] = 1'b1;
      end
    end
  end

  assign monitor_take = service_take & ~readback_grant;
  assign readback_pop_o = (readback_grant != '0);

  assign rotation[0] = monitor_next_q;

  for (genvar step = 1; step <= NumLanes; step++) begin : gen_rotation
    assign rotation[step] = ((rotation[step-1] == LastMonitor)
        || ((rotation[step-1] == LastOwnMonitor) && !any_input_enabled)) ?
        '0 : rotation[step-1] + 1'b1;
  end

  always_comb begin
    monitor_total = '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      monitor_offset[lane] = monitor_total;
      monitor_total = monitor_total + (LaneIndexWidth + 1)'(monitor_take[lane]);
    end
  end

  // Selects written as one-hot muxes, so no index can run past an array.
  // The counter values are picked from the registered rotation first, which
  // keeps the wide counter mux off the path from the pulls.
  always_comb begin
    candidate_value = '0;
    for (int unsigned step = 0; step < NumLanes; step++) begin
      for (int unsigned counter = 0; counter < NumMonitorCountersMerge; counter++) begin
        if (rotation[step] == MonitorIndexWidth'(counter)) begin
          candidate_value[step] = monitor_values_i[counter];
        end
      end
    end

    monitor_index = '0;
    monitor_value = '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      for (int unsigned step = 0; step < NumLanes; step++) begin
        if (monitor_offset[lane] == (LaneIndexWidth + 1)'(step)) begin
          monitor_index[lane] = rotation[step];
          monitor_value[lane] = candidate_value[step];
        end
      end
    end

    monitor_next_d = rotation[0];
    for (int unsigned step = 0; step <= NumLanes; step++) begin
      if (monitor_total == (LaneIndexWidth + 1)'(step)) begin
        monitor_next_d = rotation[step];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      monitor_next_q <= '0;
    end else begin
      monitor_next_q <= monitor_next_d;
    end
  end

  // Lanes
  // Frames are always offered outside reset. rst_ni is the synchronized chip
  // reset, a flop output, and the first frame must be offered in the cycle
  // after its release, before any lane register has seen a clock edge.
  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane
    nd_framer_lane u_lane (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .take_i           (lane_ready_i[lane]),
        .service_ratio_i  (service_ratio_i),
        .service_due_o    (service_due[lane]),
        .data_pace_i      (data_pace_i),
        .layout_i         (active_source_q),
        .layout_change_i  (layout_change),
        .readback_grant_i (readback_grant[lane]),
        .readback_i       (readback_i),
        .readback_origin_i(readback_origin_i),
        .monitor_index_i  (monitor_index[lane]),
        .monitor_value_i  (monitor_value[lane]),
        .cut_request_i    (cut_request[lane]),
        .cut_take_o       (lane_cut_take[lane]),
        .forward_request_i(forward_request[lane]),
        .forward_payload_i(forward_payload_i),
        .forward_pop_o    (lane_forward_pop[lane]),
        .data_valid_i     (data_valid[lane]),
        .data_i           (data[lane]),
        .data_pop_o       (data_pop[lane]),
        .data_offered_o   (data_offered[lane]),
        .frame_o          (lane_frame_o[lane])
    );
  end

  assign lane_valid_o = {NumLanes{rst_ni}};

  // Assertions
  `ND_ASSERT_HANDSHAKE(input_held_a, in_valid_i, in_ready_o, in_payload_i, clk_i, rst_ni)
  `ND_ASSERT(input_code_legal_a,
             in_valid_i |-> (in_payload_i.lanes inside {Lanes1, Lanes2, Lanes4}), clk_i, rst_ni)
  `ND_ASSERT(stream_starts_on_lane_zero_a, (head_pop && head.stream_start) |-> (deal_lane_q == '0),
             clk_i, rst_ni)
  `ND_ASSERT(code_fixed_in_stream_a,
             (head_valid && !head.stream_start) |-> (head.lanes == active_lanes_q), clk_i, rst_ni)
  `ND_ASSERT(source_fixed_in_stream_a,
             (head_valid && !head.stream_start) |-> (head.source_field == active_source_q), clk_i,
             rst_ni)
  `ND_ASSERT(own_source_zero_a,
             (head_valid && head.source_field) |-> (head.data[SourceLowBit+:SourceWidth] == '0),
             clk_i, rst_ni)
  `ND_ASSERT(readback_on_data_lane_a, (readback_grant & ~carries_data) == '0, clk_i, rst_ni)
  `ND_ASSERT(forward_pop_when_offered_a, (forward_pop_o & ~forward_valid_i) == '0, clk_i, rst_ni)
  `ND_ASSERT(cut_take_when_owed_a, (cut_take_o & ~cut_valid_i) == '0, clk_i, rst_ni)
  `ND_ASSERT(forward_only_with_source_field_a, (forward_pop_o != '0) |-> active_source_q, clk_i,
             rst_ni)
  `ND_ASSERT_KNOWN(merge_control_known_a, {forward_valid_i, cut_valid_i, merge_enable_i,
                                           merge_lane_i, data_pace_i}, clk_i, rst_ni)
  `ND_ASSERT(code_change_after_drain_a, (head_pop && code_change) |-> lanes_drained, clk_i, rst_ni)
  `ND_ASSERT(readback_pop_onehot_a, $onehot0(readback_grant), clk_i, rst_ni)
  `ND_ASSERT(readback_pop_when_valid_a, readback_pop_o |-> readback_valid_i, clk_i, rst_ni)
  `ND_ASSERT(input_count_in_range_a, input_count <= InputCountWidth'(InputDepth), clk_i, rst_ni)
  `ND_ASSERT(monitor_in_range_a, monitor_next_q <= LastMonitor, clk_i, rst_ni)
  `ND_ASSERT(no_valid_in_reset_a, !rst_ni |-> (lane_valid_o == '0), clk_i, 1'b1)
  `ND_ASSERT_KNOWN(ready_known_a, lane_ready_i, clk_i, rst_ni)

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane_assert
    `ND_ASSERT(lane_push_with_room_a, lane_push[lane] |-> lane_room[lane], clk_i, rst_ni)
    `ND_ASSERT(lane_count_in_range_a, lane_count[lane] <= LaneCountWidth'(LaneDepth), clk_i, rst_ni)
    `ND_ASSERT(inactive_lane_empty_a,
               (LaneIndexWidth + 1)'($unsigned(
                   lane
               )) >= nd_lane_count(
                   active_lanes_q
               ) |-> !data_valid[lane],
               clk_i, rst_ni)
    `ND_ASSERT_HANDSHAKE(frame_held_a, lane_valid_o[lane], lane_ready_i[lane], lane_frame_o[lane],
                         clk_i, rst_ni)
    `ND_ASSERT(forward_pop_on_taken_lane_a, (lane_forward_pop[lane] != '0) |-> lane_ready_i[lane],
               clk_i, rst_ni)
  end

  for (genvar input_index = 0; input_index < NumInputs; input_index++) begin : gen_input_assert
    `ND_ASSERT(forward_pop_on_own_lane_a,
               forward_pop_o[input_index] |-> lane_ready_i[forward_lane_i[input_index]], clk_i,
               rst_ni)
    `ND_ASSERT(cut_take_on_pulled_lane_a, (cut_take_o[input_index] & ~lane_ready_i) == '0, clk_i,
               rst_ni)
    `ND_COVER(forward_pop_c, forward_pop_o[input_index], clk_i, rst_ni)
    `ND_COVER(cut_take_c, cut_take_o[input_index] != '0, clk_i, rst_ni)
    `ND_COVER(forward_beside_cut_c, forward_pop_o[input_index] && (cut_valid_i[input_index] != '0),
              clk_i, rst_ni)
  end

  `ND_COVER(four_lane_pull_c, lane_ready_i == '1, clk_i, rst_ni)
  `ND_COVER(code_change_c, head_pop && code_change, clk_i, rst_ni)
  `ND_COVER(readback_and_monitor_c, readback_pop_o && (monitor_take != '0), clk_i, rst_ni)
  `ND_COVER(readback_held_off_lane_c,
            readback_valid_i && (service_take != '0) && ((service_take & carries_data) == '0),
            clk_i, rst_ni)
  `ND_COVER(readback_on_merge_lane_c, (readback_grant & ~counted_lanes) != '0, clk_i, rst_ni)
  `ND_COVER(layout_change_c, layout_change, clk_i, rst_ni)
  `ND_COVER(quiet_apply_c, quiet_apply, clk_i, rst_ni)
  `ND_ASSERT(quiet_apply_alone_a, quiet_apply |-> !head_pop, clk_i, rst_ni)
  `ND_COVER(merge_counter_c, (monitor_take != '0) && (monitor_next_q > LastOwnMonitor), clk_i,
            rst_ni)
  `ND_COVER(rotation_wrap_own_c,
            (monitor_total != '0) && (monitor_next_q == LastOwnMonitor) && !any_input_enabled,
            clk_i, rst_ni)
  `ND_COVER(rotation_wrap_merge_c, (monitor_total != '0) && (monitor_next_q == LastMonitor), clk_i,
            rst_ni)

endmodule
