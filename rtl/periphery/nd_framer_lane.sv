// One output lane: the frame register, its scrambler and the service count.
// When the serializer takes the offered frame, the lane picks the next one in
// the same cycle (service frame if due, else an owed cut frame, else a
// forwarded payload, else the head of its own payload FIFO under the data
// pace, else idle), scrambles it and registers it, so a pull every cycle is
// served. The register resets to frame 0, an idle frame under the reset value
// of SERVICE_RATIO, so a frame is offered in the first cycle after reset.

`include "nd_assert.svh"

module nd_framer_lane
  import nd_pkg::*;
(
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic                                                         take_i,
    input  logic         [      ServiceRatioWidth-1:0]                   service_ratio_i,
    output logic                                                         service_due_o,
    input  logic         [          DataPaceWidth-1:0]                   data_pace_i,
    input  logic                                                         layout_i,
    input  logic                                                         layout_change_i,
    input  logic                                                         readback_grant_i,
    input  nd_readback_t                                                 readback_i,
    input  logic         [            SourceWidth-1:0]                   readback_origin_i,
    input  logic         [MonitorSelectWidthMerge-1:0]                   monitor_index_i,
    input  logic         [           MonitorWidth-1:0]                   monitor_value_i,
    input  logic         [              NumInputs-1:0]                   cut_request_i,
    output logic         [              NumInputs-1:0]                   cut_take_o,
    input  logic         [              NumInputs-1:0]                   forward_request_i,
    input  logic         [              NumInputs-1:0][PayloadWidth-1:0] forward_payload_i,
    output logic         [              NumInputs-1:0]                   forward_pop_o,
    input  logic                                                         data_valid_i,
    input  logic         [           PayloadWidth-1:0]                   data_i,
    output logic                                                         data_pop_o,
    output logic                                                         data_offered_o,
    output logic         [             FrameWidth-1:0]                   frame_o
);

  // Frame payload fields
  localparam int unsigned IdleFillWidth = PayloadWidth - BlockTypeWidth - 1;
  localparam int unsigned ReadbackZeroWidth =
      PayloadWidth - BlockTypeWidth - ReadbackSourceWidth - ReadbackAddrWidth - 1 - SourceWidth
      - RegDataWidth;
  localparam int unsigned MonitorLowIndexWidth = 5;
  localparam int unsigned MonitorZeroWidth =
      PayloadWidth - BlockTypeWidth - MonitorSelectWidthMerge - 1 - MonitorWidth;
  localparam int unsigned CutFillWidth = PayloadWidth - BlockTypeWidth - SourceWidth;
  localparam logic [DataPaceWidth-1:0] PaceCountMax = '1;

  localparam logic [PayloadWidth-1:0] FirstPayload = {BlockIdle, IdleFillWidth'(0), 1'b0};

  if (nd_reg_pkg::ResetServiceRatio == 1) begin : gen_ratio_check
    $error("frame 0 must be an idle frame under the reset service ratio");
  end

  if (MonitorSelectWidthMerge != MonitorLowIndexWidth + 1) begin : gen_index_check
    $error("the monitor frame holds a 6-bit counter index");
  end

  // Frame 0 scrambled from the all-ones state
  function automatic logic [PayloadWidth+ScramblerWidth-1:0] scramble_first();
    logic [ScramblerWidth-1:0] state;
    logic [  PayloadWidth-1:0] line;
    state = '1;
    for (int unsigned bit_index = 0; bit_index < PayloadWidth; bit_index++) begin
      line[bit_index] = FirstPayload[bit_index] ^ state[38] ^ state[ScramblerWidth-1];
      state = {state[ScramblerWidth-2:0], line[bit_index]};
    end
    return {line, state};
  endfunction

  localparam logic [PayloadWidth+ScramblerWidth-1:0] FirstScrambled = scramble_first();
  localparam logic [FrameWidth-1:0] FirstFrame = {
    SyncControl, FirstScrambled[PayloadWidth+ScramblerWidth-1:ScramblerWidth]
  };
  localparam logic [ScramblerWidth-1:0] FirstState = FirstScrambled[ScramblerWidth-1:0];

  logic [FrameWidth-1:0] frame_d, frame_q;
  logic [ScramblerWidth-1:0] state_d, state_q;
  logic data_offered_d, data_offered_q;
  logic [DataPaceWidth-1:0] pace_count_d, pace_count_q;
  logic [InputIndexWidth-1:0] last_forward_d, last_forward_q;
  logic layout_owed_d, layout_owed_q;
  logic pace_open;
  logic choose_cut;
  logic choose_layout_idle;
  logic choose_forward;
  logic choose_data;
  logic choose_idle;
  logic [NumInputs-1:0] cut_select;
  logic [NumInputs-1:0] forward_select;
  logic [InputIndexWidth-1:0] forward_input;
  logic [PayloadWidth-1:0] forward_payload;
  logic [SyncWidth-1:0] sync;
  logic [PayloadWidth-1:0] payload;
  logic [PayloadWidth-1:0] scrambled;

  // Service count
  nd_framer_service_count u_service_count (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .take_i         (take_i),
      .service_ratio_i(service_ratio_i),
      .service_due_o  (service_due_o)
  );

  // Cut frames, lowest input first
  always_comb begin
    cut_select = '0;
    for (int unsigned input_index = 0; input_index < NumInputs; input_index++) begin
      if (cut_request_i[input_index] && (cut_select == '0)) begin
        cut_select[input_index] = 1'b1;
      end
    end
  end

  // Forwarded payloads, round robin from the input after the last one served:
  // first the inputs above the pointer, then the others from input 0
  always_comb begin
    forward_select = '0;
    for (int unsigned input_index = 0; input_index < NumInputs; input_index++) begin
      if (forward_request_i[input_index] && (InputIndexWidth'(input_index) > last_forward_q)
          && (forward_select == '0)) begin
        forward_select[input_index] = 1'b1;
      end
    end
    for (int unsigned input_index = 0; input_index < NumInputs; input_index++) begin
      if (forward_request_i[input_index] && (InputIndexWidth'(input_index) <= last_forward_q)
          && (forward_select == '0)) begin
        forward_select[input_index] = 1'b1;
      end
    end

    forward_input   = last_forward_q;
    forward_payload = '0;
    for (int unsigned input_index = 0; input_index < NumInputs; input_index++) begin
      if (forward_select[input_index]) begin
        forward_input   = InputIndexWidth'(input_index);
        forward_payload = forward_payload_i[input_index];
      end
    end
  end

  // Next frame
  // A data frame in a new layout waits for an idle frame that states it, so a
  // receiver never meets the new layout before it has been told.
  assign pace_open = (data_pace_i < DataPaceWidth'(2)) || (pace_count_q >= data_pace_i - 1'b1);
  assign choose_cut = !service_due_o && (cut_request_i != '0);
  assign choose_layout_idle = !service_due_o && !choose_cut && layout_owed_q;
  assign choose_forward = !service_due_o && !choose_cut && !layout_owed_q
      && (forward_request_i != '0);
  assign choose_data = !service_due_o && !choose_cut && !layout_owed_q && !choose_forward
      && pace_open && data_valid_i;
  assign choose_idle = !service_due_o && !choose_cut && !choose_forward && !choose_data;

  assign data_pop_o = take_i && choose_data;
  assign cut_take_o = (take_i && choose_cut) ? cut_select : '0;
  assign forward_pop_o = (take_i && choose_forward) ? forward_select : '0;

  always_comb begin
    logic [SourceWidth-1:0] cut_source;
    cut_source = '0;
    for (int unsigned input_index = 0; input_index < NumInputs; input_index++) begin
      if (cut_select[input_index]) cut_source = SourceWidth'(input_index + 1);
    end

    sync = SyncControl;
    payload = {BlockIdle, IdleFillWidth'(0), layout_i};
    if (service_due_o && readback_grant_i) begin
      payload = {
        BlockReadback,
        readback_i.source,
        readback_i.address,
        ReadbackZeroWidth'(0),
        layout_i,
        readback_origin_i,
        readback_i.data
      };
    end else if (service_due_o) begin
      payload = {
        BlockMonitor,
        monitor_index_i[MonitorLowIndexWidth-1:0],
        monitor_index_i[MonitorSelectWidthMerge-1],
        MonitorZeroWidth'(0),
        layout_i,
        monitor_value_i
      };
    end else if (choose_cut) begin
      payload = {BlockCut, CutFillWidth'(0), cut_source};
    end else if (choose_forward) begin
      sync = SyncData;
      payload = forward_payload;
    end else if (choose_data) begin
      sync = SyncData;
      payload = data_i;
    end
  end

  nd_framer_scrambler u_scrambler (
      .payload_i(payload),
      .state_i  (state_q),
      .payload_o(scrambled),
      .state_o  (state_d)
  );

  assign frame_d = {sync, scrambled};
  assign data_offered_d = take_i ? choose_data : data_offered_q;

  // Pace count, layout owed and round robin pointer
  always_comb begin
    pace_count_d   = pace_count_q;
    last_forward_d = last_forward_q;
    layout_owed_d  = layout_owed_q;
    if (take_i) begin
      if (choose_data) begin
        pace_count_d = '0;
      end else if (pace_count_q != PaceCountMax) begin
        pace_count_d = pace_count_q + 1'b1;
      end
      if (choose_forward) begin
        last_forward_d = forward_input;
      end
      if (choose_idle) begin
        layout_owed_d = 1'b0;
      end
    end
    if (layout_change_i) begin
      layout_owed_d = 1'b1;
    end
  end

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= FirstFrame;
      state_q <= FirstState;
      data_offered_q <= 1'b0;
      pace_count_q <= PaceCountMax;
      last_forward_q <= InputIndexWidth'(NumInputs - 1);
      layout_owed_q <= 1'b0;
    end else begin
      data_offered_q <= data_offered_d;
      pace_count_q   <= pace_count_d;
      last_forward_q <= last_forward_d;
      layout_owed_q  <= layout_owed_d;
      if (take_i) begin
        frame_q <= frame_d;
        state_q <= state_d;
      end
    end
  end

  assign frame_o = frame_q;
  assign data_offered_o = data_offered_q;

  // Assertions
  `ND_ASSERT(ratio_never_one_a, service_ratio_i != ServiceRatioWidth'(1), clk_i, rst_ni)
  `ND_ASSERT(frame_held_a, !take_i |=> $stable(frame_o), clk_i, rst_ni)
  `ND_ASSERT(grant_only_when_due_a, readback_grant_i |-> (take_i && service_due_o), clk_i, rst_ni)
  `ND_ASSERT(pop_only_with_data_a, data_pop_o |-> data_valid_i, clk_i, rst_ni)
  `ND_ASSERT(cut_take_when_owed_a,
             (cut_take_o != '0) |-> (take_i && ((cut_take_o & ~cut_request_i) == '0)), clk_i,
             rst_ni)
  `ND_ASSERT(forward_pop_when_offered_a,
             (forward_pop_o != '0) |-> (take_i && ((forward_pop_o & ~forward_request_i) == '0)),
             clk_i, rst_ni)
  `ND_ASSERT(one_choice_a, $onehot0({data_pop_o, cut_take_o, forward_pop_o}), clk_i, rst_ni)
  `ND_ASSERT(cut_before_forward_a, (forward_pop_o != '0) |-> (cut_request_i == '0), clk_i, rst_ni)
  `ND_ASSERT(
      pace_kept_a,
      (data_pop_o && (data_pace_i >= DataPaceWidth'(2))) |-> (pace_count_q >= data_pace_i - 1'b1),
      clk_i, rst_ni)
  `ND_ASSERT(layout_before_data_a, (data_pop_o || (forward_pop_o != '0)) |-> !layout_owed_q, clk_i,
             rst_ni)
  `ND_ASSERT(pace_counts_frames_a,
             (take_i && !data_pop_o && (pace_count_q != PaceCountMax)) |=> (pace_count_q == $past
             (pace_count_q) + 1'b1), clk_i, rst_ni)
  `ND_ASSERT(forward_pointer_in_range_a, last_forward_q < InputIndexWidth'(NumInputs), clk_i,
             rst_ni)
  `ND_ASSERT_KNOWN(take_known_a, take_i, clk_i, rst_ni)
  `ND_ASSERT_KNOWN(frame_known_a, frame_o, clk_i, rst_ni)

  `ND_COVER(cut_sent_c, cut_take_o != '0, clk_i, rst_ni)
  `ND_COVER(forward_sent_c, forward_pop_o != '0, clk_i, rst_ni)
  `ND_COVER(forward_contended_c, take_i && choose_forward && !$onehot(forward_request_i), clk_i,
            rst_ni)
  `ND_COVER(
      pace_held_c,
      take_i && !service_due_o && !choose_cut && !choose_forward && !layout_owed_q && data_valid_i && !pace_open,
      clk_i, rst_ni)
  `ND_COVER(layout_idle_c, take_i && choose_layout_idle, clk_i, rst_ni)
  `ND_COVER(layout_held_data_c,
            take_i && choose_layout_idle && (data_valid_i || (forward_request_i != '0)), clk_i,
            rst_ni)

endmodule
