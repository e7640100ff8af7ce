// One output lane: the frame register, its scrambler and the service count.
// When the serializer takes the offered frame, the lane picks the next one in
// the same cycle (service frame if due, else the head of its payload FIFO, else
// idle), scrambles it and registers it, so a pull every cycle is served. The
// register resets to frame 0, an idle frame under the reset value of
// SERVICE_RATIO, so a frame is offered in the first cycle after reset.

`include "nd_assert.svh"

module nd_framer_lane
  import nd_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      take_i,
    input  logic              [ServiceRatioWidth-1:0] service_ratio_i,
    output logic                                      service_due_o,
    input  logic                                      readback_grant_i,
    input  nd_readback_t                              readback_i,
    input  nd_monitor_index_e                         monitor_index_i,
    input  logic              [     MonitorWidth-1:0] monitor_value_i,
    input  logic                                      data_valid_i,
    input  logic              [     PayloadWidth-1:0] data_i,
    output logic                                      data_pop_o,
    output logic                                      data_offered_o,
    output logic              [       FrameWidth-1:0] frame_o
);

  // Zero fills of the frame payloads
  localparam int unsigned IdleFillWidth = PayloadWidth - BlockTypeWidth;
  localparam int unsigned ReadbackFillWidth =
      IdleFillWidth - ReadbackSourceWidth - ReadbackAddrWidth - RegDataWidth;
  localparam int unsigned MonitorFillWidth = IdleFillWidth - MonitorSelectWidth - MonitorWidth;

  localparam logic [PayloadWidth-1:0] IdlePayload = {BlockIdle, IdleFillWidth'(0)};

  if (nd_reg_pkg::ResetServiceRatio == 1) begin : gen_ratio_check
    $error("frame 0 must be an idle frame under the reset service ratio");
  end

  // Frame 0 scrambled from the all-ones state
  function automatic logic [PayloadWidth+ScramblerWidth-1:0] scramble_first();
    logic [ScramblerWidth-1:0] state;
    logic [  PayloadWidth-1:0] line;
    state = '1;
    for (int unsigned bit_index = 0; bit_index < PayloadWidth; bit_index++) begin
      line[bit_index] = IdlePayload[bit_index] ^ state[38] ^ state[ScramblerWidth-1];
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
  logic choose_data;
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

  // Next frame
  assign choose_data = !service_due_o && data_valid_i;
  assign data_pop_o  = take_i && choose_data;

  always_comb begin
    sync = SyncControl;
    payload = IdlePayload;
    if (service_due_o && readback_grant_i) begin
      payload = {
        BlockReadback, readback_i.source, readback_i.address, ReadbackFillWidth'(0), readback_i.data
      };
    end else if (service_due_o) begin
      payload = {BlockMonitor, monitor_index_i, MonitorFillWidth'(0), monitor_value_i};
    end else if (data_valid_i) begin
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

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= FirstFrame;
      state_q <= FirstState;
      data_offered_q <= 1'b0;
    end else begin
      data_offered_q <= data_offered_d;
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
  `ND_ASSERT_KNOWN(take_known_a, take_i, clk_i, rst_ni)
  `ND_ASSERT_KNOWN(frame_known_a, frame_o, clk_i, rst_ni)

endmodule
