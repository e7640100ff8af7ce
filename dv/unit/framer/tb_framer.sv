// Self-checking test of nd_lane_framer against a lane reference kept in the testbench

module tb_framer;
  import nd_pkg::*;
  import nd_reg_pkg::ResetServiceRatio;

  localparam int unsigned Episodes = 12;
  localparam int unsigned EpisodeCycles = 6000;
  localparam int unsigned EpisodeLimit = 200000;
  localparam int unsigned TailCycles = 300;
  localparam int unsigned ResetEpisode = 6;
  localparam int unsigned ThroughputEpisode = 3;
  localparam int unsigned ReadbackQueueDepth = 16;
  localparam int unsigned MaxRounds = 6;
  localparam int unsigned ChangeEpisode = 10;
  localparam int unsigned QuietChangeEpisode = 11;
  localparam int unsigned ChangeSpacing = 1100;
  localparam int unsigned RestartGap = 40;
  localparam int unsigned RestartRatio = 11;

  typedef enum int {
    PullAlways,
    PullRandom,
    PullBursty,
    PullPeriodic
  } pull_style_e;

  typedef enum int {
    ExpectIdle,
    ExpectDataOrIdle,
    ExpectService
  } expect_kind_e;

  typedef struct {
    logic [PayloadWidth-1:0] data;
    logic stream_start;
    nd_lane_code_e code;
    int stream;
    int lane;
  } payload_record_t;

  // Scripted episodes: service ratio after reset and whether every lane pulls every cycle
  int unsigned episode_ratio[Episodes] = '{50, 2, 3, 0, 7, 255, 4, 2, 5, 50, 9, 6};
  logic episode_all_pull[Episodes] = '{1, 0, 0, 0, 0, 1, 0, 0, 0, 0, 1, 0};

  // Ratios written in the middle of the change episodes
  int unsigned change_ratios[6] = '{3, 0, 17, 2, 200, 5};

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1.0 clk = !clk;
  end

  // Device under test
  logic in_valid;
  logic in_ready;
  nd_payload_t in_payload;
  logic [ServiceRatioWidth-1:0] service_ratio;
  logic readback_valid;
  nd_readback_t readback;
  logic readback_pop;
  logic [NumMonitorCounters-1:0][31:0] monitor_values;
  logic [NumLanes-1:0][65:0] lane_frame;
  logic [NumLanes-1:0] lane_valid;
  logic [NumLanes-1:0] lane_ready;
  nd_lane_code_e active_lanes;

  nd_lane_framer u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .in_valid_i      (in_valid),
      .in_ready_o      (in_ready),
      .in_payload_i    (in_payload),
      .service_ratio_i (service_ratio),
      .readback_valid_i(readback_valid),
      .readback_i      (readback),
      .readback_pop_o  (readback_pop),
      .monitor_values_i(monitor_values),
      .lane_frame_o    (lane_frame),
      .lane_valid_o    (lane_valid),
      .lane_ready_i    (lane_ready),
      .active_lanes_o  (active_lanes)
  );

  // Results
  int unsigned errors;
  int unsigned checks;
  int unsigned data_frames;
  int unsigned idle_frames;
  int unsigned readback_frames;
  int unsigned monitor_frames;
  int unsigned lane_changes;
  int unsigned first_cycle_pulls;
  int unsigned reset_checks;
  int unsigned throughput_idles;
  int unsigned ratio_changes;
  int unsigned ratio_loads;
  int unsigned ratio_starts;

  function automatic void fail(input string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic void check(input logic condition, input string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  // Spec scrambler, bit serial: plain bit = line ^ S[38] ^ S[57], then S takes the line bit
  function automatic logic [PayloadWidth+ScramblerWidth-1:0] descramble(
      input logic [ScramblerWidth-1:0] state, input logic [PayloadWidth-1:0] line);
    logic [PayloadWidth-1:0] plain;
    for (int i = 0; i < PayloadWidth; i++) begin
      plain[i] = line[i] ^ state[38] ^ state[57];
      state = {state[ScramblerWidth-2:0], line[i]};
    end
    return {plain, state};
  endfunction

  function automatic int lane_count(input nd_lane_code_e code);
    return (code == Lanes4) ? 4 : (code == Lanes2) ? 2 : 1;
  endfunction

  // Stimulus state
  payload_record_t pending[$];
  nd_readback_t readback_queue[$];
  int unsigned episode;
  int unsigned episode_cycle;
  logic episode_running;
  logic input_taken;
  int next_stream;
  nd_lane_code_e last_code;
  pull_style_e pull_style[NumLanes];
  int unsigned pull_percent[NumLanes];
  int unsigned pull_period[NumLanes];
  int unsigned burst_left[NumLanes];
  logic burst_on[NumLanes];
  int unsigned input_percent;
  int unsigned readback_rate;
  int unsigned code_change_percent;
  int unsigned readback_serial;

  // Reference state
  payload_record_t lane_queue[NumLanes][$];
  int stream_size[int];
  int stream_taken[int];
  nd_lane_code_e stream_code[int];
  int oldest_open_stream;
  logic [ScramblerWidth-1:0] descrambler[NumLanes];
  longint frames[NumLanes];
  expect_kind_e expect_kind[NumLanes];
  logic [PayloadWidth-1:0] expect_payload[NumLanes];
  int monitor_next;
  nd_lane_code_e previous_active;
  logic first_cycle;
  logic seen_data;
  int unsigned payloads_left;

  // Service count of each lane: the ratio in use and the position of the next
  // frame. A lane loads SERVICE_RATIO when it chooses a service frame, and at
  // every frame while its ratio is 0.
  int unsigned lane_ratio[NumLanes];
  int unsigned lane_position[NumLanes];
  int unsigned change_index;
  int unsigned restart_cycle;

  // Stream generation
  function automatic void add_stream();
    nd_lane_code_e code;
    int rounds;
    int lanes;
    int choice;
    code = last_code;
    if (episode == ThroughputEpisode) begin
      code = Lanes1;
    end else if (($urandom % 100) < code_change_percent) begin
      choice = $urandom % 3;
      code   = (choice == 0) ? Lanes1 : (choice == 1) ? Lanes2 : Lanes4;
    end
    lanes = lane_count(code);
    rounds = 1 + ($urandom % MaxRounds);
    stream_size[next_stream] = rounds * lanes;
    stream_taken[next_stream] = 0;
    stream_code[next_stream] = code;
    for (int index = 0; index < rounds * lanes; index++) begin
      payload_record_t record;
      record.data = {$urandom, $urandom};
      record.data[63] = (index < lanes);
      record.stream_start = (index == 0);
      record.code = code;
      record.stream = next_stream;
      record.lane = index % lanes;
      pending.push_back(record);
      payloads_left++;
    end
    last_code = code;
    next_stream++;
  endfunction

  function automatic void start_episode_stimulus();
    service_ratio = ResetServiceRatio;
    input_percent = (episode == ThroughputEpisode) ? 100 : 20 + ($urandom % 81);
    readback_rate = 20 + ($urandom % 300);
    code_change_percent = 10 + ($urandom % 80);
    for (int lane = 0; lane < NumLanes; lane++) begin
      pull_style[lane] = pull_style_e'($urandom % 4);
      if (episode_all_pull[episode] || (episode == ThroughputEpisode && lane == 0)) begin
        pull_style[lane] = PullAlways;
      end
      pull_percent[lane] = 5 + ($urandom % 96);
      pull_period[lane] = 2 + ($urandom % 32);
      burst_left[lane] = 0;
      burst_on[lane] = 1'b0;
    end
  endfunction

  function automatic void reset_reference();
    pending.delete();
    readback_queue.delete();
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_queue[lane].delete();
      descrambler[lane] = '1;
      frames[lane] = 0;
      expect_kind[lane] = ExpectIdle;
      expect_payload[lane] = {BlockIdle, 56'd0};
    end
    stream_size.delete();
    stream_taken.delete();
    stream_code.delete();
    next_stream = 0;
    oldest_open_stream = 0;
    payloads_left = 0;
    last_code = Lanes1;
    monitor_next = 0;
    previous_active = Lanes1;
    seen_data = 1'b0;
    change_index = 0;
    restart_cycle = 0;
    // Frame 0 is offered at reset, so the next frame has position 1
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_ratio[lane] = int'(ResetServiceRatio);
      lane_position[lane] = (ResetServiceRatio == 0) ? 0 : 1;
    end
    // Frame 0 is a service frame only for a ratio of 1, which the register block never gives
    if (service_ratio == ServiceRatioWidth'(1)) fail("ratio 1 is not a legal framer input");
  endfunction

  // Lane ready patterns
  function automatic logic next_ready(input int lane);
    case (pull_style[lane])
      PullAlways:   return 1'b1;
      PullRandom:   return ($urandom % 100) < pull_percent[lane];
      PullPeriodic: return (episode_cycle % pull_period[lane]) == 0;
      default: begin
        if (burst_left[lane] == 0) begin
          burst_on[lane]   = !burst_on[lane];
          burst_left[lane] = burst_on[lane] ? 1 + ($urandom % 40) : 50 + ($urandom % 350);
        end
        burst_left[lane]--;
        return burst_on[lane];
      end
    endcase
  endfunction

  // Drive inputs on the falling edge
  always @(negedge clk) begin
    if (rst_n && episode_running && !first_cycle) begin
      episode_cycle++;

      // Payload input, held until taken
      if (!in_valid || input_taken) begin
        in_valid <= 1'b0;
        if (pending.size() > 0 && (($urandom % 100) < input_percent)) begin
          in_payload <= '{
              stream_start: pending[0].stream_start,
              lanes: pending[0].code,
              data: pending[0].data
          };
          in_valid <= 1'b1;
        end
      end

      // Lane pulls
      for (int lane = 0; lane < NumLanes; lane++) begin
        lane_ready[lane] <= next_ready(lane);
      end

      // Readback queue
      if ((readback_queue.size() < ReadbackQueueDepth) && (($urandom % readback_rate) == 0)) begin
        nd_readback_t entry;
        readback_serial++;
        entry.source = nd_readback_source_e'($urandom % 4);
        entry.address = 20'($urandom);
        entry.data = 16'(readback_serial);
        readback_queue.push_back(entry);
      end
      readback_valid <= (readback_queue.size() > 0);
      if (readback_queue.size() > 0) begin
        readback <= readback_queue[0];
      end

      // Monitor counters
      for (int index = 0; index < NumMonitorCounters; index++) begin
        if (($urandom % 4) == 0) monitor_values[index] <= $urandom;
      end
    end
  end

  // Service frame due at the next choice of a lane, then the count moves on
  function automatic logic take_position(input int lane);
    logic service;
    service = (lane_ratio[lane] != 0) && (lane_position[lane] == lane_ratio[lane] - 1);
    if (service || lane_ratio[lane] == 0) begin
      if (lane_ratio[lane] != int'(service_ratio)) begin
        ratio_loads++;
        if (lane_ratio[lane] == 0) ratio_starts++;
      end
      lane_ratio[lane] = int'(service_ratio);
      lane_position[lane] = 0;
    end else begin
      lane_position[lane]++;
    end
    return service;
  endfunction

  // Check the frame a lane hands over at a pull
  function automatic void check_frame(input int lane);
    logic [PayloadWidth+ScramblerWidth-1:0] result;
    logic [PayloadWidth-1:0] plain;
    logic [1:0] sync;
    string where;

    where = $sformatf("episode %0d lane %0d frame %0d", episode, lane, frames[lane]);
    sync = lane_frame[lane][65:64];
    result = descramble(descrambler[lane], lane_frame[lane][63:0]);
    plain = result[PayloadWidth+ScramblerWidth-1:ScramblerWidth];
    descrambler[lane] = result[ScramblerWidth-1:0];

    case (expect_kind[lane])
      ExpectService: begin
        check(sync == SyncControl && plain == expect_payload[lane], $sformatf(
              "%s: service frame %b %h, expected %h", where, sync, plain, expect_payload[lane]));
        if (plain[63:56] == BlockReadback) readback_frames++;
        else monitor_frames++;
      end
      ExpectIdle: begin
        check(sync == SyncControl && plain == {BlockIdle, 56'd0}, $sformatf(
              "%s: first frame %b %h is not idle", where, sync, plain));
        idle_frames++;
      end
      default: begin
        if (sync == SyncData) begin
          payload_record_t record;
          data_frames++;
          seen_data = 1'b1;
          if (lane_queue[lane].size() == 0) begin
            fail($sformatf("%s: data frame %h with no payload due on this lane", where, plain));
          end else begin
            record = lane_queue[lane].pop_front();
            check(plain == record.data, $sformatf(
                  "%s: data %h, expected %h of stream %0d", where, plain, record.data, record.stream
                  ));
            check(active_lanes == record.code, $sformatf(
                  "%s: stream %0d of code %0d sent while %0d lanes are active",
                  where,
                  record.stream,
                  record.code,
                  active_lanes
                  ));
            stream_taken[record.stream]++;
            payloads_left--;
          end
        end else begin
          check(sync == SyncControl && plain == {BlockIdle, 56'd0}, $sformatf(
                "%s: frame %b %h where data or idle was due", where, sync, plain));
          idle_frames++;
          if (episode == ThroughputEpisode && lane == 0 && seen_data && pending.size() > 0) begin
            throughput_idles++;
          end
        end
      end
    endcase
    frames[lane]++;
  endfunction

  // Expect the next frame of a lane, chosen at this pull
  function automatic void decide_frame(input int lane, inout logic readback_granted);
    if (take_position(lane)) begin
      expect_kind[lane] = ExpectService;
      if (readback_valid && !readback_granted) begin
        readback_granted = 1'b1;
        expect_payload[lane] = {
          BlockReadback, 4'(readback.source), readback.address, 16'd0, readback.data
        };
      end else begin
        expect_payload[lane] = {
          BlockMonitor, 5'(monitor_next), 19'd0, monitor_values[monitor_next]
        };
        monitor_next = (monitor_next + 1) % NumMonitorCounters;
      end
    end else begin
      expect_kind[lane] = ExpectDataOrIdle;
    end
  endfunction

  function automatic void start_ratio_change(input int unsigned ratio);
    ratio_changes++;
    service_ratio <= ServiceRatioWidth'(ratio);
  endfunction

  // Check on the rising edge, from the values before it
  always @(posedge clk) begin
    logic readback_granted;
    input_taken = 1'b0;
    if (!rst_n) begin
      check(lane_valid == '0, "frame offered in reset");
      reset_checks++;
    end else if (episode_running) begin
      check(lane_valid == '1, "lane not offering a frame outside reset");

      // Input payloads
      if (in_valid && in_ready) begin
        payload_record_t record;
        record = pending.pop_front();
        check(in_payload.data == record.data, "input driver out of step");
        lane_queue[record.lane].push_back(record);
        input_taken = 1'b1;
      end

      // Lane count changes only after every earlier payload has left
      if (active_lanes != previous_active) begin
        lane_changes++;
        while (oldest_open_stream < next_stream &&
               stream_taken[oldest_open_stream] == stream_size[oldest_open_stream]) begin
          oldest_open_stream++;
        end
        check(oldest_open_stream < next_stream && stream_code[oldest_open_stream] == active_lanes,
              $sformatf(
              "episode %0d: lane code %0d active before earlier streams left", episode, active_lanes
              ));
      end
      previous_active = active_lanes;

      // Frames taken, then the frames chosen, lowest lane first
      if (first_cycle && lane_ready != '0) first_cycle_pulls++;
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (lane_ready[lane]) check_frame(lane);
      end

      readback_granted = 1'b0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (lane_ready[lane]) decide_frame(lane, readback_granted);
      end
      check(readback_pop == readback_granted, $sformatf(
            "episode %0d: readback pop %b, expected %b", episode, readback_pop, readback_granted));
      if (readback_granted) void'(readback_queue.pop_front());
      first_cycle = 1'b0;

      // Ratio changes take effect at the next edge. After reset the register
      // holds its reset value, and the episode ratio is written at once.
      if (episode_cycle == 0 && int'(service_ratio) != episode_ratio[episode]) begin
        start_ratio_change(episode_ratio[episode]);
      end else if ((episode == ChangeEpisode || episode == QuietChangeEpisode) &&
                   episode_cycle > 0 && (episode_cycle % ChangeSpacing) == 0 &&
                   change_index < $size(
              change_ratios
          )) begin
        start_ratio_change(change_ratios[change_index]);
        change_index++;
        if (change_index == 3) restart_cycle = episode_cycle + RestartGap;
      end else if (change_index == 3 && episode_cycle == restart_cycle) begin
        start_ratio_change(RestartRatio);
        restart_cycle = 0;
      end
    end
  end

  // Episodes
  task automatic run_episode();
    int unsigned cycles;
    start_episode_stimulus();
    reset_reference();
    in_valid = 1'b0;
    readback_valid = 1'b0;

    // Release reset on a falling edge with a pull in the first cycle
    @(negedge clk);
    episode_cycle = 0;
    rst_n = 1'b1;
    first_cycle = 1'b1;
    episode_running = 1'b1;
    lane_ready[0] = 1'b1;
    for (int lane = 1; lane < NumLanes; lane++) lane_ready[lane] = 1'($urandom % 2);

    cycles = 0;
    while (episode_running) begin
      @(posedge clk);
      cycles++;
      if (pending.size() < 8 && cycles < EpisodeCycles) add_stream();
      if (episode == ResetEpisode && cycles == EpisodeCycles / 2) begin
        // Reset in the middle of traffic, between clock edges
        #0.3;
        rst_n = 1'b0;
        episode_running = 1'b0;
        #0.1;
        check(lane_valid == '0, "frame offered after reset was asserted");
        reset_checks++;
      end else if (cycles >= EpisodeCycles && payloads_left == 0) begin
        repeat (TailCycles) @(posedge clk);
        episode_running = 1'b0;
      end else if (cycles >= EpisodeLimit) begin
        fail($sformatf(
             "episode %0d: %0d payloads still out after %0d cycles", episode, payloads_left, cycles
             ));
        episode_running = 1'b0;
      end
    end

    if (episode != ResetEpisode) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        check(
            lane_queue[lane].size() == 0, $sformatf(
            "episode %0d lane %0d: %0d payloads never sent", episode, lane, lane_queue[lane].size()
            ));
      end
    end

    // Reset for the next episode
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  initial begin
    errors = 0;
    checks = 0;
    readback_serial = 0;
    rst_n = 1'b0;
    episode_running = 1'b0;
    first_cycle = 1'b0;
    in_valid = 1'b0;
    in_payload = '0;
    lane_ready = '0;
    readback_valid = 1'b0;
    readback = '0;
    service_ratio = ResetServiceRatio;
    for (int index = 0; index < NumMonitorCounters; index++) monitor_values[index] = $urandom;
    repeat (4) @(negedge clk);

    for (episode = 0; episode < Episodes; episode++) begin
      run_episode();
      $display("episode %0d ratio %0d: %0d data, %0d idle, %0d readback, %0d monitor frames",
               episode, episode_ratio[episode], data_frames, idle_frames, readback_frames,
               monitor_frames);
    end

    check(throughput_idles == 0, $sformatf(
          "%0d idle frames on a lane pulling every cycle with data waiting", throughput_idles));
    if (data_frames == 0 || idle_frames == 0 || readback_frames == 0 || monitor_frames == 0 ||
        lane_changes == 0 || first_cycle_pulls == 0 || reset_checks == 0 || ratio_changes == 0 ||
        ratio_loads == 0 || ratio_starts == 0) begin
      fail($sformatf(
           "a check never ran: %0d data, %0d idle, %0d readback, %0d monitor",
           data_frames,
           idle_frames,
           readback_frames,
           monitor_frames
           ));
      fail($sformatf(
           "or: %0d lane changes, %0d first pulls, %0d resets, %0d ratio changes, %0d loads, %0d starts",
           lane_changes,
           first_cycle_pulls,
           reset_checks,
           ratio_changes,
           ratio_loads,
           ratio_starts
           ));
    end
    $display("%0d checks, %0d errors, %0d lane changes, %0d first-cycle pulls, %0d ratio changes",
             checks, errors, lane_changes, first_cycle_pulls, ratio_changes);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // Watchdog
  initial begin
    #(2 * 3000000);
    $error("watchdog: test did not finish");
    $finish;
  end

endmodule
