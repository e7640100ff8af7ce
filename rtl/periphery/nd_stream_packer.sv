// Stream packer: packs the encoder's fields into 64-bit payloads and frames
// them into streams. Field bits collect in a 128-bit window without payload
// prefixes, and every payload takes 50, 59 or 63 bits off its top, depending
// on whether it carries the stream header, only the stream number or neither.
// A stream with the fine time or the source field has the extended header, and
// with the source field every payload gives two more bits to its source.
// A stream is closed at an item boundary by its event count, by an event with
// other modes, or when nothing waits and the payload buffer has run empty. The
// close appends the end-of-stream bits and pads to a whole round of lanes.

`include "nd_assert.svh"

module nd_stream_packer
  import nd_pkg::*;
  import nd_reg_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                in_valid_i,
    output logic                                in_ready_o,
    input  nd_field_t                           in_field_i,
    input  logic        [StreamEventsWidth-1:0] stream_events_i,
    input  logic                                buffer_empty_i,
    output logic                                out_valid_o,
    input  logic                                out_ready_i,
    output nd_payload_t                         out_payload_o,
    output logic                                idle_o
);

  localparam int unsigned BitWindowWidth = 2 * PayloadWidth;
  localparam int unsigned FillWidth = 8;
  localparam int unsigned StreamHeaderWidth = 9;
  localparam int unsigned ExtendedHeaderWidth = StreamHeaderWidth + LaneCodeWidth + 1;
  localparam int unsigned SourceHeaderWidth = ExtendedHeaderWidth + 1;
  localparam int unsigned HeaderCapacity = PayloadWidth - 1 - StreamNumberWidth - StreamHeaderWidth;
  localparam int unsigned ExtendedCapacity =
      PayloadWidth - 1 - StreamNumberWidth - ExtendedHeaderWidth;
  localparam int unsigned SourceHeaderCapacity =
      PayloadWidth - 1 - SourceWidth - StreamNumberWidth - SourceHeaderWidth;
  localparam logic [LaneCodeWidth-1:0] LanesExtended = '1;
  localparam int unsigned NumberCapacity = PayloadWidth - 1 - StreamNumberWidth;
  localparam int unsigned SourceNumberCapacity = NumberCapacity - SourceWidth;
  localparam int unsigned PlainCapacity = PayloadWidth - 1;
  localparam int unsigned SourcePlainCapacity = PlainCapacity - SourceWidth;
  localparam logic [SourceWidth-1:0] OwnSource = '0;
  localparam int unsigned EndBits = 2;
  localparam int unsigned PayloadIndexWidth = 3;
  localparam int unsigned OutputDepth = 2;

  typedef enum logic [1:0] {
    PackIdle,
    PackOpen,
    PackClosing
  } pack_state_e;

  pack_state_e state_q, state_d;
  logic [BitWindowWidth-1:0] window_q, window_d;
  logic [FillWidth-1:0] fill_q, fill_d;
  nd_out_mode_t stream_mode_q, stream_mode_d;
  nd_out_mode_t last_mode_q, last_mode_d;
  logic [StreamNumberWidth-1:0] stream_number_q, stream_number_d;
  logic [StreamEventsWidth-1:0] event_limit_q, event_limit_d;
  logic [StreamEventsWidth-1:0] event_count_q, event_count_d;
  logic boundary_q, boundary_d;
  logic [PayloadIndexWidth-1:0] payload_index_q, payload_index_d;
  logic [LaneSelectWidth-1:0] lane_phase_q, lane_phase_d;

  // Payload formation
  logic [ActiveLaneCountWidth-1:0] lane_count;
  logic [FillWidth-1:0] capacity;
  logic can_emit;
  logic emit;
  logic output_ready;
  logic [StreamHeaderWidth-1:0] stream_header;
  logic [ExtendedHeaderWidth-1:0] extended_header;
  logic [SourceHeaderWidth-1:0] source_header;
  nd_payload_t payload;
  logic [BitWindowWidth-1:0] window_taken;
  logic [BitWindowWidth-1:0] window_after;
  logic [FillWidth-1:0] fill_after;
  logic [LaneSelectWidth-1:0] lane_phase_next;

  assign lane_count = nd_lane_count(stream_mode_q.lanes);
  assign stream_header = {
    stream_mode_q.lanes,
    stream_mode_q.raw_map,
    stream_mode_q.tot_off,
    stream_mode_q.prefix_table,
    stream_mode_q.bcid_enable,
    stream_mode_q.l1id_enable
  };
  assign extended_header = {
    LanesExtended,
    stream_header[StreamHeaderWidth-LaneCodeWidth-1:0],
    stream_mode_q.lanes,
    stream_mode_q.fine_time
  };
  assign source_header = {extended_header, 1'b1};

  // The source bits of the chip's own payloads stay 0
  always_comb begin
    payload = '0;
    payload.stream_start = (payload_index_q == '0);
    payload.source_field = stream_mode_q.source_field;
    payload.lanes = stream_mode_q.lanes;
    if ((payload_index_q == '0) && stream_mode_q.source_field) begin
      capacity = FillWidth'(SourceHeaderCapacity);
      payload.data = {
        1'b1,
        OwnSource,
        stream_number_q,
        source_header,
        window_q[BitWindowWidth-1-:SourceHeaderCapacity]
      };
      window_taken = window_q << SourceHeaderCapacity;
    end else if ((payload_index_q == '0) && stream_mode_q.fine_time) begin
      capacity = FillWidth'(ExtendedCapacity);
      payload.data = {
        1'b1, stream_number_q, extended_header, window_q[BitWindowWidth-1-:ExtendedCapacity]
      };
      window_taken = window_q << ExtendedCapacity;
    end else if (payload_index_q == '0) begin
      capacity = FillWidth'(HeaderCapacity);
      payload.data = {
        1'b1, stream_number_q, stream_header, window_q[BitWindowWidth-1-:HeaderCapacity]
      };
      window_taken = window_q << HeaderCapacity;
    end else if ((payload_index_q < lane_count) && stream_mode_q.source_field) begin
      capacity = FillWidth'(SourceNumberCapacity);
      payload.data = {
        1'b1, OwnSource, stream_number_q, window_q[BitWindowWidth-1-:SourceNumberCapacity]
      };
      window_taken = window_q << SourceNumberCapacity;
    end else if (payload_index_q < lane_count) begin
      capacity = FillWidth'(NumberCapacity);
      payload.data = {1'b1, stream_number_q, window_q[BitWindowWidth-1-:NumberCapacity]};
      window_taken = window_q << NumberCapacity;
    end else if (stream_mode_q.source_field) begin
      capacity = FillWidth'(SourcePlainCapacity);
      payload.data = {1'b0, OwnSource, window_q[BitWindowWidth-1-:SourcePlainCapacity]};
      window_taken = window_q << SourcePlainCapacity;
    end else begin
      capacity = FillWidth'(PlainCapacity);
      payload.data = {1'b0, window_q[BitWindowWidth-1-:PlainCapacity]};
      window_taken = window_q << PlainCapacity;
    end
  end

  assign can_emit = ((state_q == PackOpen) && (fill_q >= capacity))
      || ((state_q == PackClosing) && ((fill_q != '0) || (lane_phase_q != '0)));
  assign emit = can_emit && output_ready;
  assign lane_phase_next = (ActiveLaneCountWidth'(lane_phase_q) + ActiveLaneCountWidth'(1)
      == lane_count) ? '0 : lane_phase_q + LaneSelectWidth'(1);

  always_comb begin
    window_after = window_q;
    fill_after   = fill_q;
    if (emit) begin
      window_after = window_taken;
      fill_after   = (fill_q > capacity) ? fill_q - capacity : '0;
    end
  end

  // Stream control
  logic [PayloadWidth-1:0] field_mask;
  logic [PayloadWidth-1:0] field_bits;
  logic space_for_field;
  logic space_for_end;
  logic mode_breaks_stream;
  logic limit_reached;
  logic output_idle;
  logic close_stream;
  logic take_field;
  nd_out_mode_t opening_mode;

  assign field_mask = ~({PayloadWidth{1'b1}} >> in_field_i.length);
  assign field_bits = in_field_i.bits & field_mask;
  assign space_for_field = (fill_after <= FillWidth'(PayloadWidth));
  assign space_for_end = (fill_after <= FillWidth'(BitWindowWidth - EndBits));
  assign mode_breaks_stream = in_valid_i && in_field_i.first && in_field_i.is_event
      && (in_field_i.mode != stream_mode_q);
  assign limit_reached = (event_count_q >= event_limit_q);
  assign output_idle = !in_valid_i && buffer_empty_i;
  assign close_stream = (state_q == PackOpen) && boundary_q && space_for_end
      && (mode_breaks_stream || limit_reached || output_idle);
  assign in_ready_o = space_for_field
      && ((state_q == PackIdle) || ((state_q == PackOpen) && !close_stream
          && !(boundary_q && (mode_breaks_stream || limit_reached))));
  assign take_field = in_valid_i && in_ready_o;
  assign opening_mode = in_field_i.is_event ? in_field_i.mode : last_mode_q;

  always_comb begin
    state_d = state_q;
    window_d = window_after;
    fill_d = fill_after;
    stream_mode_d = stream_mode_q;
    last_mode_d = last_mode_q;
    stream_number_d = stream_number_q;
    event_limit_d = event_limit_q;
    event_count_d = event_count_q;
    boundary_d = boundary_q;
    payload_index_d = payload_index_q;
    lane_phase_d = lane_phase_q;

    if (emit) begin
      if (payload_index_q != '1) begin
        payload_index_d = payload_index_q + 1'b1;
      end
      lane_phase_d = lane_phase_next;
    end

    case (state_q)
      PackIdle: begin
        if (take_field) begin
          state_d = PackOpen;
          stream_mode_d = opening_mode;
          last_mode_d = opening_mode;
          event_limit_d = (stream_events_i == '0) ? StreamEventsWidth'(1) : stream_events_i;
          event_count_d = '0;
          payload_index_d = '0;
          lane_phase_d = '0;
        end
      end
      PackOpen: begin
        if (close_stream) begin
          state_d = PackClosing;
          fill_d  = fill_after + FillWidth'(EndBits);
        end
      end
      default: begin
        if (emit && (fill_after == '0) && (lane_phase_next == '0)) begin
          state_d = PackIdle;
          stream_number_d = stream_number_q + 1'b1;
        end
      end
    endcase

    if (take_field) begin
      window_d = window_after | ({field_bits, {PayloadWidth{1'b0}}} >> fill_after);
      fill_d = fill_after + FillWidth'(in_field_i.length);
      boundary_d = in_field_i.last;
      if (in_field_i.first && in_field_i.is_event) begin
        event_count_d = ((state_q == PackIdle) ? '0 : event_count_q) + StreamEventsWidth'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PackIdle;
      window_q <= '0;
      fill_q <= '0;
      stream_mode_q <= ResetOutputMode;
      last_mode_q <= ResetOutputMode;
      stream_number_q <= '0;
      event_limit_q <= StreamEventsWidth'(1);
      event_count_q <= '0;
      boundary_q <= 1'b0;
      payload_index_q <= '0;
      lane_phase_q <= '0;
    end else begin
      state_q <= state_d;
      window_q <= window_d;
      fill_q <= fill_d;
      stream_mode_q <= stream_mode_d;
      last_mode_q <= last_mode_d;
      stream_number_q <= stream_number_d;
      event_limit_q <= event_limit_d;
      event_count_q <= event_count_d;
      boundary_q <= boundary_d;
      payload_index_q <= payload_index_d;
      lane_phase_q <= lane_phase_d;
    end
  end

  // Output register pair, so the emit decision sees a registered ready
  nd_fifo #(
      .WIDTH($bits(nd_payload_t)),
      .DEPTH(OutputDepth)
  ) u_output (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (emit),
      .in_ready_o (output_ready),
      .in_data_i  (payload),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_payload_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // No stream open, no field offered and no payload held
  assign idle_o = (state_q == PackIdle) && !in_valid_i && !out_valid_o;

  // Assertions
  `ND_ASSERT_KNOWN(control_known_a, {in_valid_i, out_ready_i, buffer_empty_i}, clk_i, rst_ni)
  `ND_ASSERT_HANDSHAKE(in_handshake_a, in_valid_i, in_ready_o, in_field_i, clk_i, rst_ni)
  `ND_ASSERT_HANDSHAKE(out_handshake_a, out_valid_o, out_ready_i, out_payload_o, clk_i, rst_ni)
  `ND_ASSERT(
      field_length_in_range_a,
      in_valid_i |-> ((in_field_i.length != '0) && (in_field_i.length <= FieldLengthWidth'(PayloadWidth))),
      clk_i, rst_ni)
  `ND_ASSERT(lane_code_not_extended_a, stream_mode_q.lanes != nd_lane_code_e'(LanesExtended),
             clk_i, rst_ni)
  `ND_ASSERT(stream_opens_at_item_a, (take_field && (state_q == PackIdle)) |-> in_field_i.first,
             clk_i, rst_ni)
  `ND_ASSERT(fill_in_range_a, fill_q <= FillWidth'(BitWindowWidth), clk_i, rst_ni)
  `ND_ASSERT(window_clear_past_fill_a, (window_q << fill_q) == '0, clk_i, rst_ni)
  `ND_ASSERT(idle_window_empty_a, (state_q == PackIdle) |-> (fill_q == '0), clk_i, rst_ni)
  `ND_ASSERT(no_payload_lost_a, can_emit && !output_ready |=> can_emit, clk_i, rst_ni)
  `ND_ASSERT(
      own_source_zero_a,
      (emit && stream_mode_q.source_field) |-> (payload.data[SourceLowBit+:SourceWidth] == OwnSource),
      clk_i, rst_ni)
  `ND_COVER(mode_close_c, close_stream && mode_breaks_stream, clk_i, rst_ni)
  `ND_COVER(limit_close_c, close_stream && limit_reached, clk_i, rst_ni)
  `ND_COVER(idle_close_c, close_stream && output_idle, clk_i, rst_ni)
  `ND_COVER(padding_round_c, (state_q == PackClosing) && emit && (fill_q == '0), clk_i, rst_ni)
  `ND_COVER(source_header_c, emit && stream_mode_q.source_field && (payload_index_q == '0), clk_i,
            rst_ni)
  `ND_COVER(
      source_number_c,
      emit && stream_mode_q.source_field && (payload_index_q == PayloadIndexWidth'(1)) && (lane_count > 1),
      clk_i, rst_ni)
  `ND_COVER(
      source_change_c,
      close_stream && mode_breaks_stream && (in_field_i.mode.source_field != stream_mode_q.source_field),
      clk_i, rst_ni)

endmodule
