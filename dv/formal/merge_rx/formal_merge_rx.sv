// Formal harness of nd_merge_rx: forwarded payloads leave whole, in order, each once or counted

module formal_merge_rx
  import nd_pkg::*;
#(
    parameter int unsigned FORWARD_DEPTH = 4
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic [     FrameWidth-1:0] frame_i,
    input logic                       valid_i,
    input logic                       lock_i,
    input logic                       control_enable_i,
    input logic [LaneSelectWidth-1:0] control_lane_i,
    input logic                       source_field_i,
    input logic                       forward_pop_i,
    input logic [       NumLanes-1:0] cut_take_i,
    input logic                       readback_ready_i,
    input logic                       watch_i
);

  localparam int unsigned CountWidth = $clog2(FORWARD_DEPTH + 1);
  localparam int unsigned DiscardCountWidth = $clog2(FORWARD_DEPTH + 2);

  localparam int unsigned NewStreamBit = 63;
  localparam int unsigned MarkBit = 60;

  // Source written by input 0
  localparam logic [SourceWidth-1:0] Origin = SourceWidth'(1);

  // Plain payload of a frame, from its line bits and the 58 line bits before
  // it (oldest at bit 0). The taps of x^58 + x^39 + 1 sit 58 and 39 bits back.
  function automatic logic [PayloadWidth-1:0] descramble(input logic [PayloadWidth-1:0] line,
                                                         input logic [ScramblerWidth-1:0] earlier);
    logic [ScramblerWidth+PayloadWidth-1:0] bits;
    bits = {line, earlier};
    for (int index = 0; index < PayloadWidth; index++) begin
      descramble[index] = bits[ScramblerWidth+index] ^ bits[index+19] ^ bits[index];
    end
  endfunction

  logic                                 active_enable;
  logic         [  LaneSelectWidth-1:0] active_lane;
  logic                                 forward_valid;
  logic         [     PayloadWidth-1:0] forward_payload;
  logic         [  LaneSelectWidth-1:0] forward_lane;
  logic         [         NumLanes-1:0] cut_valid;
  logic                                 readback_valid;
  nd_readback_t                         readback;
  logic         [                  1:0] readback_origin;
  logic                                 readback_dropped;
  logic                                 forwarded;
  logic         [DiscardCountWidth-1:0] discards;
  logic                                 input_error;
  logic                                 lock_loss;
  logic                                 lock_sync;
  logic                                 forwarding;

  nd_merge_rx #(
      .INPUT_INDEX  (0),
      .FORWARD_DEPTH(FORWARD_DEPTH)
  ) dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .frame_i           (frame_i),
      .valid_i           (valid_i),
      .lock_i            (lock_i),
      .control_enable_i  (control_enable_i),
      .control_lane_i    (control_lane_i),
      .source_field_i    (source_field_i),
      .active_enable_o   (active_enable),
      .active_lane_o     (active_lane),
      .forward_valid_o   (forward_valid),
      .forward_payload_o (forward_payload),
      .forward_lane_o    (forward_lane),
      .forward_pop_i     (forward_pop_i),
      .cut_valid_o       (cut_valid),
      .cut_take_i        (cut_take_i),
      .readback_valid_o  (readback_valid),
      .readback_o        (readback),
      .readback_origin_o (readback_origin),
      .readback_ready_i  (readback_ready_i),
      .readback_dropped_o(readback_dropped),
      .forwarded_o       (forwarded),
      .discards_o        (discards),
      .input_error_o     (input_error),
      .lock_loss_o       (lock_loss),
      .lock_o            (lock_sync),
      .forwarding_o      (forwarding)
  );

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  start_in_reset_m :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // The lane framer pops and takes only what is offered
  pop_offered_m :
  assume property (@(posedge clk_i) !rst_ni || !forward_pop_i || forward_valid);
  take_offered_m :
  assume property (@(posedge clk_i) !rst_ni || ((cut_take_i & ~cut_valid) == '0));

  // Data payloads as the specification defines them
  // A data frame is used when the synchronized lock is high and it is not the
  // first frame since reset or the last lock rise. The enable and lane in
  // force are the register's, taken at each new-stream payload.
  logic                       first_pending_q;
  logic [ ScramblerWidth-1:0] last_line_q;
  logic [   PayloadWidth-1:0] plain;
  logic                       arrival;
  logic                       arrival_q;
  logic [   PayloadWidth-1:0] plain_q;
  logic                       new_stream;
  logic                       marked;
  logic                       enable_q;
  logic                       enable_now;
  logic [LaneSelectWidth-1:0] lane_q;
  logic [LaneSelectWidth-1:0] lane_now;
  logic                       enabled_arrival;

  assign plain = descramble(frame_i[PayloadWidth-1:0], last_line_q);
  assign arrival = valid_i && lock_sync && !first_pending_q && (frame_i[65:64] == SyncData);
  assign new_stream = plain_q[NewStreamBit];
  assign marked = plain_q[MarkBit];
  assign enable_now = new_stream ? control_enable_i : enable_q;
  assign lane_now = new_stream ? control_lane_i : lane_q;
  assign enabled_arrival = arrival_q && enable_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_pending_q <= 1'b1;
      last_line_q <= '1;
      arrival_q <= 1'b0;
      plain_q <= '0;
      enable_q <= 1'b0;
      lane_q <= '0;
    end else begin
      if (!lock_sync) begin
        first_pending_q <= 1'b1;
      end else if (valid_i) begin
        first_pending_q <= 1'b0;
      end
      if (valid_i && lock_sync) begin
        last_line_q <= frame_i[PayloadWidth-1:PayloadWidth-ScramblerWidth];
      end
      arrival_q <= arrival;
      plain_q   <= plain;
      if (arrival_q) begin
        enable_q <= enable_now;
        lane_q   <= lane_now;
      end
    end
  end

  // One watched payload
  // Only the payload picked by watch_i carries the mark bit, so every popped
  // payload with the mark is the watched one.
  logic watch_used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_used_q <= 1'b0;
    end else if (arrival && watch_i) begin
      watch_used_q <= 1'b1;
    end
  end

  mark_only_watched_m :
  assume property (@(posedge clk_i) !rst_ni || !arrival ||
                   (plain[MarkBit] == (watch_i && !watch_used_q)));

  // Payloads held
  // A decision shows in discards_o one cycle later. With the source field on,
  // only that arrival can be discarded. With it off, the arrival and every
  // payload held are discarded. An enabled arrival that is not discarded is
  // held until it is popped or discarded.
  logic decided_q;
  logic decided_marked_q;
  logic [PayloadWidth-1:0] decided_payload_q;
  logic [LaneSelectWidth-1:0] decided_lane_q;
  logic source_field_q;
  logic popped_q;
  logic accepted;
  logic [CountWidth-1:0] held_q;
  logic [CountWidth-1:0] held_now;

  assign accepted = decided_q && source_field_q && (discards == '0);
  assign held_now = !source_field_q ? '0 : held_q + CountWidth'(accepted) - CountWidth'(popped_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_q <= 1'b0;
      decided_marked_q <= 1'b0;
      source_field_q <= 1'b1;
      popped_q <= 1'b0;
      held_q <= '0;
    end else begin
      decided_q <= enabled_arrival;
      decided_marked_q <= enabled_arrival && marked;
      source_field_q <= source_field_i;
      popped_q <= forward_pop_i;
      held_q <= held_now;
    end
  end

  // The arrival as it must be forwarded, with the source written
  always_ff @(posedge clk_i) begin
    decided_payload_q <= {plain_q[NewStreamBit], Origin, plain_q[SourceLowBit-1:0]};
    decided_lane_q <= lane_now;
  end

  // Watched payload position: the payloads held ahead of it
  logic watched_q;
  logic [CountWidth-1:0] ahead_q;
  logic watch_start;
  logic watched_now;
  logic [CountWidth-1:0] ahead_now;
  logic watched_leaves;
  logic [PayloadWidth-1:0] watched_payload_q;
  logic [LaneSelectWidth-1:0] watched_lane_q;
  logic [PayloadWidth-1:0] watched_payload;
  logic [LaneSelectWidth-1:0] watched_lane;

  assign watch_start = decided_marked_q && accepted;
  assign watched_payload = watch_start ? decided_payload_q : watched_payload_q;
  assign watched_lane = watch_start ? decided_lane_q : watched_lane_q;
  assign watched_now = watch_start || watched_q;
  assign ahead_now = watch_start ? held_q - CountWidth'(popped_q) : ahead_q;
  assign watched_leaves = watched_now && forward_pop_i && (ahead_now == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watched_q <= 1'b0;
      ahead_q   <= '0;
    end else if (!source_field_i || watched_leaves) begin
      watched_q <= 1'b0;
    end else begin
      watched_q <= watched_now;
      ahead_q   <= ahead_now - CountWidth'(forward_pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    watched_payload_q <= watched_payload;
    watched_lane_q <= watched_lane;
  end

  // Forward FIFO state
  // The proof runs by induction, so we state what every place of the FIFO
  // holds: the watched payload with its lane at its own place, and no mark
  // bit at any other. Place 0 is the FIFO's head register, and place n is the
  // ring slot n steps after the read pointer. The ring copy of the head is
  // left free. A stored entry keeps its lane right above the payload.
  localparam int unsigned PointerWidth = (FORWARD_DEPTH > 1) ? $clog2(FORWARD_DEPTH) : 1;
  localparam int unsigned ItemWidth = LaneSelectWidth + PayloadWidth;

  logic [   CountWidth-1:0] fifo_count;
  logic [ PointerWidth-1:0] read_pointer;
  logic [ PointerWidth-1:0] write_pointer;
  int                       write_place;
  logic [    ItemWidth-1:0] watched_item;
  logic [    ItemWidth-1:0] head_item;
  logic                     head_in_place;
  logic [FORWARD_DEPTH-1:0] slot_in_place;
  logic                     head_cut_here_right;
  logic [FORWARD_DEPTH-1:0] slot_cut_here_right;

  assign fifo_count = dut.u_forward.u_fifo.count_q;
  assign read_pointer = dut.u_forward.u_fifo.read_pointer_q;
  assign write_pointer = dut.u_forward.u_fifo.write_pointer_q;
  assign write_place = (int'(read_pointer) + int'(fifo_count)) % FORWARD_DEPTH;
  assign watched_item = {watched_lane, watched_payload};
  assign head_item = dut.u_forward.u_fifo.out_data_q[ItemWidth-1:0];
  assign head_cut_here_right = (fifo_count == '0) || (dut.u_forward.head.cut_here ==
      (dut.u_forward.head.cut_lane == dut.u_forward.head.lane));
  assign head_in_place = (fifo_count == '0) ||
      ((watched_now && (ahead_now == '0)) ? (head_item == watched_item) : !head_item[MarkBit]);

  for (genvar slot = 0; slot < FORWARD_DEPTH; slot++) begin : gen_slot
    int                         place;
    logic [      ItemWidth-1:0] item;
    logic                       item_cut_here;
    logic [LaneSelectWidth-1:0] item_cut_lane;
    logic [LaneSelectWidth-1:0] item_lane;

    assign place = (slot >= int'(read_pointer)) ? slot - int'(read_pointer) :
        FORWARD_DEPTH + slot - int'(read_pointer);
    assign item = dut.u_forward.u_fifo.storage_q[slot][ItemWidth-1:0];
    assign item_cut_here = dut.u_forward.u_fifo.storage_q[slot][ItemWidth+LaneSelectWidth];
    assign item_cut_lane = dut.u_forward.u_fifo.storage_q[slot][ItemWidth+:LaneSelectWidth];
    assign item_lane = dut.u_forward.u_fifo.storage_q[slot][PayloadWidth+:LaneSelectWidth];
    assign slot_cut_here_right[slot] = (place == 0) || (place >= int'(fifo_count)) ||
        (item_cut_here == (item_cut_lane == item_lane));
    assign slot_in_place[slot] = (place == 0) || (place >= int'(fifo_count)) ||
        ((watched_now && (int'(ahead_now) == place)) ? (item == watched_item) : !item[MarkBit]);
  end

  // Descrambler state
  // The receiver's descrambler holds the last 58 line bits newest first, and
  // takes a frame one cycle after the harness.
  logic [ScramblerWidth-1:0] line_newest_first;

  always_comb begin
    for (int index = 0; index < ScramblerWidth; index++) begin
      line_newest_first[index] = last_line_q[ScramblerWidth-1-index];
    end
  end

  // Invariants
  first_pending_tracks_a :
  assert property (@(posedge clk_i) !rst_ni || (first_pending_q == dut.first_pending_q));
  line_taken_a :
  assert property (@(posedge clk_i) !rst_ni || !dut.frame_seen_q ||
                   (last_line_q == dut.frame_q[PayloadWidth-1:PayloadWidth-ScramblerWidth]));
  line_tracks_a :
  assert property (@(posedge clk_i) !rst_ni || dut.frame_seen_q ||
                   (line_newest_first == dut.descrambler_q));
  arrival_tracks_a :
  assert property (@(posedge clk_i) !rst_ni || (arrival_q == dut.is_data));
  payload_tracks_a :
  assert property (@(posedge clk_i) !rst_ni || !arrival_q || (plain_q == dut.payload));
  enable_tracks_a :
  assert property (@(posedge clk_i) !rst_ni || (enable_q == dut.active_enable_q));
  lane_tracks_a :
  assert property (@(posedge clk_i) !rst_ni || (lane_q == dut.active_lane_q));
  one_mark_a :
  assert property (@(posedge clk_i) !rst_ni ||
                   ((int'(arrival_q && marked) + int'(decided_marked_q) + int'(watched_q)) <=
                    int'(watch_used_q)));
  decided_marked_a :
  assert property (@(posedge clk_i) !rst_ni || !decided_marked_q || decided_payload_q[MarkBit]);
  watched_marked_a :
  assert property (@(posedge clk_i) !rst_ni || !watched_q || watched_payload_q[MarkBit]);
  held_is_count_a :
  assert property (@(posedge clk_i) !rst_ni || (held_now == fifo_count));
  fifo_flags_a :
  assert property (@(posedge clk_i) !rst_ni ||
                   ((dut.u_forward.u_fifo.out_valid_q == (fifo_count != '0)) &&
                    (dut.u_forward.u_fifo.full_q == (fifo_count == CountWidth'(FORWARD_DEPTH)))));
  read_pointer_a :
  assert property (@(posedge clk_i) !rst_ni || (int'(read_pointer) < FORWARD_DEPTH));
  write_pointer_a :
  assert property (@(posedge clk_i) !rst_ni || (write_place == int'(write_pointer)));
  head_in_place_a :
  assert property (@(posedge clk_i) !rst_ni || head_in_place);
  slots_in_place_a :
  assert property (@(posedge clk_i) !rst_ni || (slot_in_place == '1));
  head_cut_here_a :
  assert property (@(posedge clk_i) !rst_ni || head_cut_here_right);
  slots_cut_here_a :
  assert property (@(posedge clk_i) !rst_ni || (slot_cut_here_right == '1));
  owed_flags_a :
  assert property (@(posedge clk_i) !rst_ni ||
                   (dut.u_forward.owed_any_q == {(dut.u_forward.owed_q[3] != '0),
                                                 (dut.u_forward.owed_q[2] != '0),
                                                 (dut.u_forward.owed_q[1] != '0),
                                                 (dut.u_forward.owed_q[0] != '0)}));

  // Properties
  held_in_range_a :
  assert property (@(posedge clk_i) !rst_ni || (held_now <= CountWidth'(FORWARD_DEPTH)));
  discard_single_a :
  assert property (@(posedge clk_i) !rst_ni || !source_field_q ||
                   (discards <= DiscardCountWidth'(decided_q)));
  discard_flushed_a :
  assert property (@(posedge clk_i) !rst_ni || source_field_q ||
                   (discards == DiscardCountWidth'(held_q) + DiscardCountWidth'(decided_q)));
  offer_while_held_a :
  assert property (@(posedge clk_i) !rst_ni || !source_field_i || (held_now == '0) ||
                   forward_valid || (cut_valid != '0));
  head_waits_only_for_own_lane_a :
  assert property (@(posedge clk_i) !rst_ni || !source_field_i || (held_now == '0) ||
                   forward_valid || cut_valid[forward_lane]);
  no_offer_when_empty_a :
  assert property (@(posedge clk_i) !rst_ni || (held_now != '0) || !forward_valid);
  watched_held_a :
  assert property (@(posedge clk_i) !rst_ni || !watched_now || (ahead_now < held_now));
  watched_in_order_a :
  assert property (@(posedge clk_i) !rst_ni || !forward_pop_i ||
                   (forward_payload[MarkBit] == (watched_now && (ahead_now == '0))));
  watched_whole_a :
  assert property (@(posedge clk_i) !rst_ni || !watched_leaves ||
                   ((forward_payload == watched_payload) && (forward_lane == watched_lane)));

endmodule
