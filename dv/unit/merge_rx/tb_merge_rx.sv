// Self-checking test of nd_merge_rx against a receiver reference kept in the testbench

module tb_merge_rx;
  import nd_pkg::*;

  localparam int unsigned InputIndex = 1;
  localparam logic [1:0] Origin = 2'(InputIndex + 1);
  localparam int unsigned ForwardDepth = 16;
  localparam int unsigned Episodes = 11;
  localparam int unsigned EpisodeCycles = 6000;
  localparam int unsigned DrainCycles = 300;
  localparam int unsigned ResetEpisode = 7;
  localparam longint unsigned CycleLimit = 200000;

  localparam logic [7:0] TypeIdle = 8'h1E;
  localparam logic [7:0] TypeReadback = 8'h4B;
  localparam logic [7:0] TypeMonitor = 8'h2D;
  localparam logic [7:0] TypeCut = 8'h55;

  // One entry of what the input owes the lane framer, in offer order
  typedef struct {
    logic is_cut;
    logic [1:0] lane;
    logic [PayloadWidth-1:0] payload;
    int stream;
    longint unsigned made;
  } item_t;

  typedef struct {
    logic [3:0]  source;
    logic [19:0] address;
    logic [15:0] data;
  } readback_t;

  // Episode settings
  typedef struct {
    int unsigned gap_max;
    int unsigned burst_percent;
    int unsigned pop_percent;
    int unsigned take_percent;
    int unsigned ready_percent;
    int unsigned error_permille;
    int unsigned fault_permille;
    int unsigned lock_drop_permille;
    int unsigned control_permille;
    int unsigned source_field_permille;
    int unsigned layout_permille;
  } episode_t;

  episode_t settings[Episodes];

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1.0 clk = !clk;
  end

  // Device under test
  logic [FrameWidth-1:0] frame;
  logic valid;
  logic lock;
  logic control_enable;
  logic [1:0] control_lane;
  logic source_field;
  logic active_enable;
  logic [1:0] active_lane;
  logic forward_valid;
  logic [PayloadWidth-1:0] forward_payload;
  logic [1:0] forward_lane;
  logic forward_pop;
  logic [NumLanes-1:0] cut_valid;
  logic [NumLanes-1:0] cut_take;
  logic readback_valid;
  nd_readback_t readback;
  logic [1:0] readback_origin;
  logic readback_ready;
  logic readback_dropped;
  logic forwarded;
  logic [4:0] discards;
  logic input_error;
  logic lock_loss;
  logic lock_status;
  logic forwarding;

  nd_merge_rx #(
      .INPUT_INDEX(InputIndex)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .frame_i           (frame),
      .valid_i           (valid),
      .lock_i            (lock),
      .control_enable_i  (control_enable),
      .control_lane_i    (control_lane),
      .source_field_i    (source_field),
      .active_enable_o   (active_enable),
      .active_lane_o     (active_lane),
      .forward_valid_o   (forward_valid),
      .forward_payload_o (forward_payload),
      .forward_lane_o    (forward_lane),
      .forward_pop_i     (forward_pop),
      .cut_valid_o       (cut_valid),
      .cut_take_i        (cut_take),
      .readback_valid_o  (readback_valid),
      .readback_o        (readback),
      .readback_origin_o (readback_origin),
      .readback_ready_i  (readback_ready),
      .readback_dropped_o(readback_dropped),
      .forwarded_o       (forwarded),
      .discards_o        (discards),
      .input_error_o     (input_error),
      .lock_loss_o       (lock_loss),
      .lock_o            (lock_status),
      .forwarding_o      (forwarding)
  );

  // Results
  longint unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned count_forwarded;
  int unsigned count_started;
  int unsigned count_full;
  int unsigned count_source_faults;
  int unsigned count_layout_discards;
  int unsigned count_source_field_discards;
  int unsigned count_flushed;
  int unsigned count_cuts;
  int unsigned count_cuts_ahead;
  int unsigned count_lane_moves;
  int unsigned count_readbacks;
  int unsigned count_readback_drops;
  int unsigned count_errors;
  int unsigned count_lock_losses;
  int unsigned count_first_skipped;
  int unsigned count_first_after_quiet_drop;
  int unsigned count_first_stale_type;
  int unsigned count_disabled;
  int unsigned count_resets;
  int unsigned count_spilled_runs;
  int unsigned count_cut_bypasses;
  int unsigned count_cut_takes[NumLanes];
  int unsigned count_lane_pops[NumLanes];

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check(input logic condition, input string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  // Lane scrambler of the sending chip: out = in ^ S[38] ^ S[57], bit 0
  // first, and the output bit enters S[0]
  logic [ScramblerWidth-1:0] send_state;

  function automatic logic [PayloadWidth-1:0] scramble(input logic [PayloadWidth-1:0] plain);
    logic [PayloadWidth-1:0] line;
    for (int i = 0; i < PayloadWidth; i++) begin
      line[i] = plain[i] ^ send_state[38] ^ send_state[57];
      send_state = {send_state[ScramblerWidth-2:0], line[i]};
    end
    return line;
  endfunction

  // Sending chip
  logic send_layout;
  int unsigned send_stream_left;
  int unsigned send_gap;
  int unsigned send_burst;
  int unsigned send_serial;

  function automatic logic [FrameWidth-1:0] make_frame(input episode_t setting);
    logic [PayloadWidth-1:0] plain;
    logic [1:0] sync;
    int unsigned choice;
    sync  = 2'b10;
    plain = '0;
    send_serial++;

    if (($urandom % 1000) < setting.layout_permille) begin
      send_layout = !send_layout;
      plain = {TypeIdle, 55'd0, send_layout};
      return {sync, scramble(plain)};
    end

    choice = $urandom % 100;
    if (choice < 72) begin
      sync = 2'b01;
      plain = {$urandom, $urandom};
      plain[15:0] = 16'(send_serial);
      plain[63] = (send_stream_left == 0);
      if (send_stream_left == 0) send_stream_left = 1 + ($urandom % 12);
      send_stream_left--;
      if (send_layout) begin
        plain[62:61] = 2'b00;
        if (($urandom % 1000) < setting.fault_permille) plain[62:61] = 2'(1 + ($urandom % 3));
      end
    end else if (choice < 82) begin
      plain = {TypeIdle, 55'd0, send_layout};
    end else if (choice < 88) begin
      plain = {TypeMonitor, 5'($urandom), 1'b0, 17'd0, send_layout, 32'($urandom)};
    end else if (choice < 97) begin
      plain = {
        TypeReadback,
        4'($urandom),
        20'($urandom),
        13'd0,
        send_layout,
        2'($urandom % 4),
        16'($urandom)
      };
    end else if (choice < 98) begin
      plain = {TypeCut, 54'd0, 2'(1 + ($urandom % 3))};
    end

    // Errors
    if (($urandom % 1000) < setting.error_permille) begin
      if ($urandom % 2) begin
        sync = ($urandom % 2) ? 2'b00 : 2'b11;
      end else if (sync == 2'b10) begin
        plain[63:56] = 8'h77 + 8'($urandom % 8);
      end
    end
    return {sync, scramble(plain)};
  endfunction

  // Receiver reference
  // The synchronized lock is the pin two cycles earlier. A frame of cycle n
  // is sorted in cycle n+1, where the FIFO count of cycle n+1 (before that
  // cycle's pop) decides whether it fits, and its events and state show in
  // cycle n+2.
  logic lock_sampled;
  logic lock_sync_now;
  logic lock_sync_last;
  logic lock_sync_before;
  logic first_pending;
  logic lock_dropped;
  logic frame_while_unlocked;
  logic [ScramblerWidth-1:0] receive_state;
  logic layout;
  logic active_enable_ref;
  logic [1:0] active_lane_ref;
  logic in_stream;
  int stream_serial;
  int current_stream;
  int popped[int];
  item_t owed[$];
  logic slot_full;
  readback_t slot;

  logic arrival_seen;
  logic arrival_used;
  logic [FrameWidth-1:0] arrival_frame;

  // Expected registered outputs of the next cycle
  logic expect_forwarded;
  int unsigned expect_discards;
  logic expect_error;
  logic expect_lock_loss;
  logic expect_dropped;

  function automatic void reset_reference();
    lock_sampled = 1'b0;
    lock_sync_now = 1'b0;
    lock_sync_last = 1'b0;
    lock_sync_before = 1'b0;
    first_pending = 1'b1;
    lock_dropped = 1'b0;
    frame_while_unlocked = 1'b0;
    layout = 1'b0;
    active_enable_ref = 1'b0;
    active_lane_ref = 2'd0;
    in_stream = 1'b0;
    current_stream = -1;
    owed.delete();
    slot_full = 1'b0;
    arrival_seen = 1'b0;
    arrival_used = 1'b0;
    expect_forwarded = 1'b0;
    expect_discards = 0;
    expect_error = 1'b0;
    expect_lock_loss = 1'b0;
    expect_dropped = 1'b0;
  endfunction

  function automatic int unsigned payloads_owed();
    int unsigned count = 0;
    foreach (owed[index]) if (!owed[index].is_cut) count++;
    return count;
  endfunction

  function automatic logic [PayloadWidth-1:0] descramble(input logic [PayloadWidth-1:0] line);
    logic [PayloadWidth-1:0] plain;
    for (int i = 0; i < PayloadWidth; i++) begin
      plain[i] = line[i] ^ receive_state[38] ^ receive_state[57];
      receive_state = {receive_state[ScramblerWidth-2:0], line[i]};
    end
    return plain;
  endfunction

  // A stream that has sent part of itself and then loses the rest is closed by a cut
  function automatic void stop_stream();
    item_t cut;
    cut.is_cut = 1'b1;
    cut.lane = active_lane_ref;
    cut.payload = '0;
    cut.stream = current_stream;
    cut.made = cycle;
    owed.push_back(cut);
    in_stream = 1'b0;
    count_cuts++;
  endfunction

  // Switching the source field off drops every payload held and keeps every
  // cut owed, which then leave ahead of anything forwarded later
  function automatic int unsigned flush_owed();
    item_t kept[$];
    int unsigned flushed = 0;
    foreach (owed[index]) begin
      if (owed[index].is_cut) begin
        item_t cut = owed[index];
        cut.made = cycle;
        kept.push_back(cut);
      end else begin
        flushed++;
      end
    end
    if (kept.size() > 1) count_spilled_runs++;
    owed = kept;
    return flushed;
  endfunction

  // A cut may leave once every payload ahead of it has left. Cuts on one lane
  // are the same frame, and cuts on different lanes leave in any order.
  function automatic int leading_cut(input logic [1:0] lane);
    foreach (owed[index]) begin
      if (!owed[index].is_cut || owed[index].made >= cycle) return -1;
      if (owed[index].lane == lane) return index;
    end
    return -1;
  endfunction

  // Payloads leave in arrival order, each after the cuts ahead of it on its
  // own lane but not after those owed on another lane
  function automatic int leading_payload();
    foreach (owed[index]) begin
      if (!owed[index].is_cut) begin
        if (owed[index].made >= cycle) return -1;
        for (int ahead = 0; ahead < index; ahead++) begin
          if (owed[ahead].lane == owed[index].lane) return -1;
        end
        return index;
      end
    end
    return -1;
  endfunction

  // Stimulus
  int unsigned episode;
  logic traffic;
  int unsigned lock_low_left;
  int unsigned quiet_left;
  int unsigned source_field_off_left;

  function automatic void drive_inputs(input episode_t setting);
    valid = 1'b0;
    frame = {FrameWidth{1'bx}};
    if (traffic) begin
      if (send_gap > 0) begin
        send_gap--;
      end else begin
        valid = 1'b1;
        frame = make_frame(setting);
        if (send_burst > 0) begin
          send_burst--;
          send_gap = 0;
        end else begin
          send_gap = $urandom % (setting.gap_max + 1);
          if (($urandom % 100) < setting.burst_percent) send_burst = 10 + ($urandom % 30);
        end
      end

      if (lock_low_left > 0) begin
        lock_low_left--;
        lock = (lock_low_left == 0);
      end else if (($urandom % 10000) < 10 * setting.lock_drop_permille) begin
        lock = 1'b0;
        lock_low_left = 1 + ($urandom % 80);
        // Half the drops deliver no frame until the synchronizer shows the
        // lock again, as a link that loses its lock does
        if ($urandom % 2) quiet_left = lock_low_left + 3;
      end
      if (quiet_left > 0) begin
        quiet_left--;
        valid = 1'b0;
        frame = {FrameWidth{1'bx}};
      end

      if (($urandom % 10000) < 10 * setting.control_permille) begin
        control_enable = ($urandom % 5) != 0;
        control_lane   = 2'($urandom);
      end

      if (source_field_off_left > 0) begin
        source_field_off_left--;
        source_field = (source_field_off_left == 0);
      end else if (($urandom % 10000) < 10 * setting.source_field_permille) begin
        source_field = 1'b0;
        source_field_off_left = 1 + ($urandom % 200);
      end
    end else begin
      lock = 1'b1;
      source_field = 1'b1;
    end
  endfunction

  function automatic void drive_ready(input episode_t setting);
    int unsigned pop_percent = traffic ? setting.pop_percent : 100;
    int unsigned take_percent = traffic ? setting.take_percent : 100;
    int unsigned ready_percent = traffic ? setting.ready_percent : 100;
    forward_pop = forward_valid && (($urandom % 100) < pop_percent);
    for (int lane = 0; lane < NumLanes; lane++) begin
      cut_take[lane] = cut_valid[lane] && (($urandom % 100) < take_percent);
    end
    readback_ready = ($urandom % 100) < ready_percent;
  endfunction

  // Checks of this cycle's outputs against the reference
  function automatic void check_outputs();
    logic [NumLanes-1:0] expect_cut;
    logic expect_payload;
    int first;
    item_t head;
    for (int lane = 0; lane < NumLanes; lane++) begin
      expect_cut[lane] = (leading_cut(2'(lane)) >= 0);
    end
    first = leading_payload();
    expect_payload = (first >= 0) && source_field;
    if (first >= 0) head = owed[first];

    check(cut_valid == expect_cut, $sformatf("cut offers %b, expected %b", cut_valid, expect_cut));
    if (expect_payload && (cut_valid != '0)) count_cut_bypasses++;
    check(forward_valid == expect_payload, $sformatf(
          "payload offer %b, expected %b", forward_valid, expect_payload));
    if (expect_payload && forward_valid) begin
      check(forward_payload == head.payload, $sformatf(
            "payload %h, expected %h", forward_payload, head.payload));
      check(forward_lane == head.lane, $sformatf(
            "payload on lane %0d, expected %0d", forward_lane, head.lane));
    end

    check(forwarded == expect_forwarded, "forwarded event");
    check(int'(discards) == int'(expect_discards), $sformatf(
          "%0d discards, expected %0d", discards, expect_discards));
    check(input_error == expect_error, $sformatf(
          "error event %b, expected %b", input_error, expect_error));
    check(lock_loss == expect_lock_loss, "lock loss event");
    check(readback_dropped == expect_dropped, "readback drop event");
    check(lock_status == lock_sync_now, "synchronized lock");
    check(forwarding == in_stream, $sformatf("forwarding %b, expected %b", forwarding, in_stream));
    check(active_enable == active_enable_ref, "active enable");
    check(active_lane == active_lane_ref, "active lane");
    check(readback_valid == slot_full, $sformatf(
          "readback valid %b, expected %b", readback_valid, slot_full));
    if (slot_full && readback_valid) begin
      check(
          {readback.source, readback.address, readback.data} ==
                {slot.source, slot.address, slot.data},
          "readback entry");
      check(readback_origin == Origin, "readback origin");
    end
  endfunction

  // One cycle of the reference, with the inputs and pops of this cycle
  function automatic void step_reference();
    int unsigned held;
    int unsigned flushed;
    logic [PayloadWidth-1:0] plain;
    logic [1:0] sync;
    logic [7:0] block_type;
    logic lock_fall;
    logic frame_error;
    logic new_stream;
    logic enable_now;
    logic [1:0] lane_now;
    logic fits;
    logic push;

    held = payloads_owed();
    expect_forwarded = 1'b0;
    expect_discards = 0;
    expect_error = 1'b0;
    expect_lock_loss = 1'b0;
    expect_dropped = 1'b0;

    // Takes and pops
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (cut_take[lane]) begin
        int index = leading_cut(2'(lane));
        if (index >= 0) owed.delete(index);
        count_cut_takes[lane]++;
      end
    end
    if (forward_pop) begin
      int index = leading_payload();
      if (index >= 0) begin
        popped[owed[index].stream] = popped.exists(owed[index].stream) ?
            popped[owed[index].stream] + 1 : 1;
        owed.delete(index);
      end
      expect_forwarded = 1'b1;
      count_forwarded++;
      count_lane_pops[forward_lane]++;
    end
    if (readback_ready && slot_full) begin
      slot_full = 1'b0;
      count_readbacks++;
    end

    // Sorting of the frame of the cycle before
    lock_fall   = lock_sync_before && !lock_sync_last;
    frame_error = 1'b0;
    if (arrival_seen) begin
      plain = descramble(arrival_frame[PayloadWidth-1:0]);
      sync = arrival_frame[FrameWidth-1:PayloadWidth];
      block_type = plain[63:56];
      if (!arrival_used) begin
        count_first_skipped++;
        // After a drop with no frame while unlocked, this frame meets a
        // stale descrambler, so a control frame reads as an unknown type.
        // It must not count as an input error.
        if (lock_dropped && !frame_while_unlocked) begin
          count_first_after_quiet_drop++;
          if (sync == 2'b10 && !(block_type inside {TypeIdle, TypeMonitor, TypeReadback, TypeCut}))
            count_first_stale_type++;
        end
        lock_dropped = 1'b0;
      end else if (sync == 2'b01) begin
        new_stream = plain[63];
        enable_now = new_stream ? control_enable : active_enable_ref;
        lane_now = new_stream ? control_lane : active_lane_ref;
        fits = enable_now && layout && source_field && (plain[62:61] == 2'b00) &&
            (held < ForwardDepth);
        push = fits && (new_stream || in_stream);
        if (new_stream && enable_now && active_enable_ref && lane_now != active_lane_ref &&
            owed.size() > 0) begin
          count_lane_moves++;
        end
        if (new_stream && enable_now && !fits && held >= ForwardDepth) count_full++;
        if (!new_stream && in_stream && held >= ForwardDepth) count_full++;
        if (enable_now && layout && plain[62:61] != 2'b00) count_source_faults++;
        if (enable_now && !layout) count_layout_discards++;
        if (enable_now && !source_field) count_source_field_discards++;
        if (!enable_now) count_disabled++;
        if (!push && in_stream && !new_stream) stop_stream();
        if (push) begin
          item_t entry;
          if (new_stream) begin
            stream_serial++;
            current_stream = stream_serial;
            count_started++;
            if (owed.size() > 0 && owed[$].is_cut) count_cuts_ahead++;
          end
          entry.is_cut = 1'b0;
          entry.lane = lane_now;
          entry.payload = {plain[63], Origin, plain[60:0]};
          entry.stream = current_stream;
          entry.made = cycle;
          owed.push_back(entry);
          in_stream = 1'b1;
        end else if (new_stream) begin
          in_stream = 1'b0;
        end
        if (enable_now && !push) expect_discards++;
        active_enable_ref = enable_now;
        active_lane_ref   = lane_now;
      end else if (sync == 2'b10 && (block_type == TypeIdle || block_type == TypeMonitor ||
                                     block_type == TypeReadback || block_type == TypeCut)) begin
        if (block_type == TypeIdle) layout = plain[0];
        if (block_type == TypeMonitor) layout = plain[32];
        if (block_type == TypeReadback) begin
          layout = plain[18];
          if (control_enable) begin
            if (slot_full) begin
              expect_dropped = 1'b1;
              count_readback_drops++;
            end else begin
              slot_full = 1'b1;
              slot.source = plain[55:52];
              slot.address = plain[51:32];
              slot.data = plain[15:0];
            end
          end
        end
        if (in_stream && !layout) stop_stream();
      end else begin
        frame_error  = 1'b1;
        expect_error = 1'b1;
        count_errors++;
        if (in_stream) stop_stream();
      end
    end

    if (lock_fall) begin
      lock_dropped = 1'b1;
      frame_while_unlocked = 1'b0;
      layout = 1'b0;
      expect_lock_loss = 1'b1;
      count_lock_losses++;
      if (in_stream) stop_stream();
    end

    if (!source_field) begin
      if (in_stream) stop_stream();
      flushed = flush_owed();
      expect_discards += flushed;
      count_flushed += flushed;
    end

    // Frame of this cycle, and the lock as the synchronizer gives it
    arrival_seen  = valid && lock_sync_now;
    arrival_used  = arrival_seen && !first_pending;
    arrival_frame = frame;
    if (valid && !lock_sync_now) frame_while_unlocked = 1'b1;
    if (!lock_sync_now) first_pending = 1'b1;
    else if (valid) first_pending = 1'b0;

    lock_sync_before = lock_sync_last;
    lock_sync_last = lock_sync_now;
    lock_sync_now = lock_sampled;
    lock_sampled = lock;
  endfunction

  // Episodes
  task automatic run_episode(input episode_t setting, input logic mid_reset);
    longint unsigned start;
    longint unsigned reset_at;
    int unsigned reset_left;
    start = cycle;
    reset_at = start + EpisodeCycles / 2;
    reset_left = 0;
    send_layout = 1'b1;
    send_stream_left = 0;
    send_gap = 0;
    send_burst = 0;
    lock_low_left = 0;
    quiet_left = 0;
    source_field_off_left = 0;
    control_enable = 1'b1;
    control_lane = 2'($urandom);
    reset_reference();

    while (cycle < start + EpisodeCycles + DrainCycles) begin
      traffic = (cycle < start + EpisodeCycles);
      if (mid_reset && cycle == reset_at) begin
        reset_left = 3;
        count_resets++;
      end
      rst_n = (reset_left == 0);
      drive_inputs(setting);
      #0.1;
      if (!rst_n) begin
        // Reset in mid traffic: nothing is offered, and the reference starts over
        reset_left--;
        forward_pop = 1'b0;
        cut_take = '0;
        readback_ready = 1'b0;
        check(!forward_valid && !cut_valid && !readback_valid, "offer during reset");
        reset_reference();
      end else begin
        drive_ready(setting);
        #0.1;
        check_outputs();
        step_reference();
      end
      @(negedge clk);
      cycle++;
      if (cycle > CycleLimit) begin
        fail("watchdog: cycle limit reached");
        $finish;
      end
    end

    check(owed.size() == 0, $sformatf("%0d payloads or cuts never offered", owed.size()));
    check(!slot_full, "readback entry never taken");

    rst_n = 1'b0;
    valid = 1'b0;
    forward_pop = 1'b0;
    cut_take = '0;
    readback_ready = 1'b0;
    repeat (3) @(negedge clk);
    cycle += 3;
  endtask

  // Lane move while a cut is owed on a held lane
  // The input forwards a stream on lane 1, lane 1 stops pulling, and the lock
  // drops inside the stream, or the source field turns off for a while, so a
  // cut is owed on lane 1 (carried by the next payload, or spilled by the
  // flush). The next stream goes
  // to lane 2, faster than the FIFO could hold it if lane 2 had to wait for
  // the cut. Lane 2 must take every payload while the cut stays owed on lane
  // 1, and the cut must leave once lane 1 pulls again.
  logic [NumLanes-1:0] lane_ready;
  int unsigned case_discards;

  task automatic directed_cycle(input logic send, input logic [1:0] sync,
                                input logic [PayloadWidth-1:0] plain);
    valid = send;
    frame = send ? {sync, scramble(plain)} : {FrameWidth{1'bx}};
    #0.1;
    forward_pop = forward_valid && lane_ready[forward_lane];
    cut_take = cut_valid & lane_ready;
    readback_ready = 1'b1;
    #0.1;
    check_outputs();
    step_reference();
    case_discards += discards;
    @(negedge clk);
    cycle++;
  endtask

  task automatic directed_gap(input int unsigned cycles);
    repeat (cycles) directed_cycle(1'b0, 2'b00, '0);
  endtask

  task automatic directed_idle();
    directed_cycle(1'b1, 2'b10, {TypeIdle, 55'd0, 1'b1});
  endtask

  task automatic directed_data(input logic first);
    logic [PayloadWidth-1:0] plain;
    send_serial++;
    plain = {$urandom, $urandom};
    plain[63] = first;
    plain[62:61] = 2'b00;
    plain[15:0] = 16'(send_serial);
    directed_cycle(1'b1, 2'b01, plain);
  endtask

  task automatic run_lane_move(input logic by_flush);
    int unsigned pops_before;
    int unsigned takes_before;
    int unsigned waits;
    reset_reference();
    lane_ready = '1;
    lock = 1'b1;
    source_field = 1'b1;
    control_enable = 1'b1;
    control_lane = 2'd1;
    rst_n = 1'b1;
    case_discards = 0;
    directed_gap(4);
    repeat (2) begin
      directed_idle();
      directed_gap(3);
    end

    for (int index = 0; index < 10; index++) begin
      directed_data(index == 0);
      directed_gap(3);
    end
    directed_gap(20);
    check(owed.size() == 0, "first stream not taken by lane 1");

    lane_ready[1] = 1'b0;
    if (by_flush) begin
      source_field = 1'b0;
      directed_gap(10);
      source_field = 1'b1;
    end else begin
      lock = 1'b0;
      directed_gap(10);
      lock = 1'b1;
    end
    directed_gap(6);
    check(cut_valid == 4'b0010, $sformatf("cut offers %b after the lock drop", cut_valid));

    control_lane = 2'd2;
    directed_idle();
    directed_gap(3);
    directed_idle();
    directed_gap(3);
    pops_before  = count_lane_pops[2];
    takes_before = count_cut_takes[1];
    for (int index = 0; index < 2 * ForwardDepth; index++) begin
      directed_data(index == 0);
      directed_gap(1);
    end
    directed_gap(10);
    check(count_lane_pops[2] - pops_before == 2 * ForwardDepth, $sformatf(
          "lane 2 took %0d payloads of %0d", count_lane_pops[2] - pops_before, 2 * ForwardDepth));
    check(case_discards == 0, $sformatf("%0d payloads discarded", case_discards));
    check(count_cut_takes[1] == takes_before && cut_valid == 4'b0010,
          "cut on lane 1 not kept while lane 1 is held");

    lane_ready[1] = 1'b1;
    waits = 0;
    while (cut_valid != '0 && waits < 4) begin
      directed_gap(1);
      waits++;
    end
    check(count_cut_takes[1] == takes_before + 1, "cut not taken when lane 1 pulls again");
    directed_gap(4);
    check(owed.size() == 0 && cut_valid == '0 && !forward_valid, "offers left after the lane move");
    rst_n = 1'b0;
    valid = 1'b0;
    forward_pop = 1'b0;
    cut_take = '0;
    repeat (3) @(negedge clk);
    cycle += 3;
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    stream_serial = 0;
    send_serial = 0;
    send_state = '1;
    receive_state = '0;
    rst_n = 1'b0;
    valid = 1'b0;
    frame = '0;
    lock = 1'b1;
    control_enable = 1'b0;
    control_lane = 2'd0;
    source_field = 1'b1;
    forward_pop = 1'b0;
    cut_take = '0;
    readback_ready = 1'b0;
    reset_reference();

    //                gap burst pop take ready err fault lock ctrl sf  layout
    settings[0]  = '{30, 0, 100, 100, 100, 0, 0, 0, 0, 0, 0};
    settings[1]  = '{30, 5, 60, 60, 80, 10, 10, 0, 4, 0, 0};
    settings[2]  = '{4, 40, 15, 50, 30, 0, 0, 0, 6, 0, 0};
    settings[3]  = '{20, 10, 70, 40, 60, 5, 5, 3, 2, 0, 2};
    settings[4]  = '{15, 15, 50, 30, 50, 5, 5, 0, 2, 3, 0};
    settings[5]  = '{25, 5, 40, 20, 20, 20, 20, 2, 3, 1, 5};
    settings[6]  = '{10, 30, 30, 70, 10, 10, 5, 2, 10, 2, 2};
    settings[7]  = '{20, 10, 50, 50, 50, 10, 10, 2, 3, 1, 2};
    settings[8]  = '{2, 60, 95, 95, 95, 3, 3, 1, 2, 1, 1};
    settings[9]  = '{40, 0, 5, 5, 5, 10, 10, 4, 6, 2, 3};
    settings[10] = '{3, 30, 10, 10, 50, 30, 20, 0, 20, 8, 0};

    repeat (4) @(negedge clk);
    cycle = 4;
    for (episode = 0; episode < Episodes; episode++) begin
      run_episode(settings[episode], episode == ResetEpisode);
      $display("episode %0d: %0d forwarded, %0d streams, %0d cuts, %0d discards when full",
               episode, count_forwarded, count_started, count_cuts, count_full);
    end
    for (int by_flush = 0; by_flush < 2; by_flush++) begin
      run_lane_move(1'(by_flush));
      $display("lane move after a %s: %0d forwarded, %0d cuts, %0d errors so far",
               by_flush ? "flush" : "lock drop", count_forwarded, count_cuts, errors);
    end

    $display("%0d flushed, %0d source faults, %0d layout off, %0d source field off", count_flushed,
             count_source_faults, count_layout_discards, count_source_field_discards);
    $display("%0d cuts ahead of payloads, %0d lane moves, %0d readbacks, %0d readback drops",
             count_cuts_ahead, count_lane_moves, count_readbacks, count_readback_drops);
    $display("%0d cycles with the source field off and several cuts owed", count_spilled_runs);
    $display("%0d payloads offered beside a cut owed on another lane", count_cut_bypasses);
    $display("%0d frame errors, %0d lock losses, %0d first frames, %0d disabled, %0d resets",
             count_errors, count_lock_losses, count_first_skipped, count_disabled, count_resets);
    $display("%0d first frames after a quiet lock drop, %0d of them stale control frames",
             count_first_after_quiet_drop, count_first_stale_type);
    if (count_forwarded == 0 || count_full == 0 || count_source_faults == 0 ||
        count_layout_discards == 0 || count_source_field_discards == 0 || count_flushed == 0 ||
        count_cuts == 0 || count_cuts_ahead == 0 || count_lane_moves == 0 ||
        count_readbacks == 0 || count_readback_drops == 0 || count_errors == 0 ||
        count_lock_losses == 0 || count_first_skipped == 0 || count_disabled == 0 ||
        count_first_after_quiet_drop == 0 || count_first_stale_type == 0 ||
        count_resets == 0 || count_spilled_runs == 0 ||
        count_cut_bypasses == 0) begin
      fail("a case of the test never happened");
    end
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // Watchdog in time, beside the cycle limit
  initial begin
    #(2.0 * CycleLimit + 1000);
    $error("watchdog: test did not finish");
    $finish;
  end

endmodule
