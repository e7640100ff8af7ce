// Self-checking test of nd_lane_framer against a lane reference kept in the testbench

module tb_framer;
  import nd_pkg::*;
  import nd_reg_pkg::ResetServiceRatio;

  localparam int unsigned Episodes = 18;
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
  localparam int unsigned PacedThroughputEpisode = 12;
  localparam int unsigned ForwardQueueLimit = 24;
  // Pauses of the merge episodes, in which the chip holds no data and the
  // source field register is written
  localparam int unsigned QuietSpacing = 1500;
  localparam int unsigned QuietStart = 1000;
  localparam int unsigned QuietLength = 250;
  localparam int unsigned QuietWrite = 60;
  // The framer applies the register after 16 quiet cycles, and the
  // specification's 32-cycle figure includes the register write
  localparam int unsigned QuietApplyCycles = 16;
  localparam int unsigned QuietApplyLimit = 24;

  typedef enum int {
    PullAlways,
    PullRandom,
    PullBursty,
    PullPeriodic
  } pull_style_e;

  typedef enum int {
    ExpectIdle,
    ExpectDataOrIdle,
    ExpectService,
    ExpectCut,
    ExpectForward
  } expect_kind_e;

  typedef struct {
    logic [PayloadWidth-1:0] data;
    logic stream_start;
    nd_lane_code_e code;
    logic source_field;
    int stream;
    int lane;
  } payload_record_t;

  // What a merge input offers: a forwarded payload or an owed cut, with its lane
  typedef struct {
    logic is_cut;
    int lane;
    logic [PayloadWidth-1:0] data;
  } offer_t;

  // Scripted episodes: service ratio after reset, whether every lane pulls
  // every cycle, and whether merge inputs, the source field and the data pace
  // are used. Episodes without merging run the chip's own frames only.
  int unsigned episode_ratio[Episodes] = '{
      50,
      2,
      3,
      0,
      7,
      255,
      4,
      2,
      5,
      50,
      9,
      6,
      7,
      5,
      3,
      50,
      0,
      4
  };
  logic episode_all_pull[Episodes] = '{1, 0, 0, 0, 0, 1, 0, 0, 0, 0, 1, 0, 1, 0, 1, 0, 0, 0};
  logic episode_merge[Episodes] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1};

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
  logic [SourceWidth-1:0] readback_origin;
  logic [DataPaceWidth-1:0] data_pace;
  logic source_register;
  logic own_quiet;
  logic [NumMonitorCountersMerge-1:0][31:0] monitor_values;
  logic [NumInputs-1:0] forward_valid;
  logic [NumInputs-1:0][PayloadWidth-1:0] forward_payload;
  logic [NumInputs-1:0][LaneSelectWidth-1:0] forward_lane;
  logic [NumInputs-1:0] forward_pop;
  logic [NumInputs-1:0][NumLanes-1:0] cut_valid;
  logic [NumInputs-1:0][NumLanes-1:0] cut_take;
  logic [NumInputs-1:0] merge_enable;
  logic [NumInputs-1:0][LaneSelectWidth-1:0] merge_lane;
  logic [NumLanes-1:0][65:0] lane_frame;
  logic [NumLanes-1:0] lane_valid;
  logic [NumLanes-1:0] lane_ready;
  nd_lane_code_e active_lanes;
  logic active_source_field;

  nd_lane_framer u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .in_valid_i           (in_valid),
      .in_ready_o           (in_ready),
      .in_payload_i         (in_payload),
      .service_ratio_i      (service_ratio),
      .data_pace_i          (data_pace),
      .source_field_i       (source_register),
      .own_quiet_i          (own_quiet),
      .readback_valid_i     (readback_valid),
      .readback_i           (readback),
      .readback_origin_i    (readback_origin),
      .readback_pop_o       (readback_pop),
      .monitor_values_i     (monitor_values),
      .forward_valid_i      (forward_valid),
      .forward_payload_i    (forward_payload),
      .forward_lane_i       (forward_lane),
      .forward_pop_o        (forward_pop),
      .cut_valid_i          (cut_valid),
      .cut_take_o           (cut_take),
      .merge_enable_i       (merge_enable),
      .merge_lane_i         (merge_lane),
      .lane_frame_o         (lane_frame),
      .lane_valid_o         (lane_valid),
      .lane_ready_i         (lane_ready),
      .active_lanes_o       (active_lanes),
      .active_source_field_o(active_source_field)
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
  int unsigned forward_frames;
  int unsigned cut_frames;
  int unsigned contended_forwards;
  int unsigned paced_idles;
  int unsigned layout_idles;
  int unsigned layout_changes;
  int unsigned source_data_frames;
  int unsigned withheld_readbacks;
  int unsigned merge_lane_readbacks;
  int unsigned merge_counters;
  int unsigned merge_wraps;
  int unsigned own_wraps;
  int unsigned origin_readbacks;
  int unsigned quiet_applies;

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

  // Frames since a lane's last own data frame, counted as if none had been sent
  localparam int PaceFree = 1000;

  // Control frame payloads of the frame table

  function automatic logic [PayloadWidth-1:0] idle_payload(input logic layout);
    return {BlockIdle, 55'd0, layout};
  endfunction

  function automatic logic [PayloadWidth-1:0] readback_payload(
      input nd_readback_t entry, input logic [1:0] origin, input logic layout);
    return {BlockReadback, 4'(entry.source), entry.address, 13'd0, layout, origin, entry.data};
  endfunction

  function automatic logic [PayloadWidth-1:0] monitor_payload(
      input int counter, input logic [31:0] value, input logic layout);
    logic [5:0] index;
    index = 6'(counter);
    return {BlockMonitor, index[4:0], index[5], 17'd0, layout, value};
  endfunction

  function automatic logic [PayloadWidth-1:0] cut_payload(input int source);
    return {BlockCut, 54'd0, 2'(source)};
  endfunction

  // Stimulus state
  payload_record_t pending[$];
  nd_readback_t readback_queue[$];
  logic [SourceWidth-1:0] origin_queue[$];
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
  logic last_source;
  int unsigned source_change_percent;
  int unsigned offer_percent[NumInputs];
  int unsigned cut_percent;
  offer_t offers[NumInputs][$];
  logic input_enable[NumInputs];
  int input_lane[NumInputs];

  // Reference state
  payload_record_t lane_queue[NumLanes][$];
  int stream_size[int];
  int stream_taken[int];
  nd_lane_code_e stream_code[int];
  logic stream_source[int];
  int oldest_open_stream;
  logic [ScramblerWidth-1:0] descrambler[NumLanes];
  longint frames[NumLanes];
  expect_kind_e expect_kind[NumLanes];
  logic [PayloadWidth-1:0] expect_payload[NumLanes];
  int monitor_next;
  nd_lane_code_e previous_active;
  logic previous_source;
  logic needs_idle[NumLanes];
  int pace_count[NumLanes];
  int last_forward[NumLanes];
  logic [NumInputs-1:0] expect_forward_pop;
  logic [NumInputs-1:0][NumLanes-1:0] expect_cut_take;
  int quiet_cycles;
  int apply_wait;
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
    if (episode_merge[episode] && (($urandom % 100) < source_change_percent)) begin
      last_source = !last_source;
    end
    if (episode == ThroughputEpisode || episode == PacedThroughputEpisode) begin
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
    stream_source[next_stream] = last_source;
    for (int index = 0; index < rounds * lanes; index++) begin
      payload_record_t record;
      record.data = {$urandom, $urandom};
      record.data[63] = (index < lanes);
      if (last_source) record.data[62:61] = '0;
      record.stream_start = (index == 0);
      record.code = code;
      record.source_field = last_source;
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
    input_percent = (episode == ThroughputEpisode || episode == PacedThroughputEpisode) ?
        100 : 20 + ($urandom % 81);
    data_pace = '0;
    if (episode == PacedThroughputEpisode) data_pace = DataPaceWidth'(2 + ($urandom % 5));
    else if (episode_merge[episode]) data_pace = DataPaceWidth'($urandom % 7);
    source_change_percent = 5 + ($urandom % 30);
    cut_percent = 1 + ($urandom % 8);
    for (int index = 0; index < NumInputs; index++) begin
      offer_percent[index] = episode_merge[episode] ? ($urandom % 40) : 0;
      input_enable[index] = 1'b0;
      input_lane[index] = $urandom % NumLanes;
    end
    readback_rate = 20 + ($urandom % 300);
    code_change_percent = 10 + ($urandom % 80);
    for (int lane = 0; lane < NumLanes; lane++) begin
      pull_style[lane] = pull_style_e'($urandom % 4);
      if (episode_all_pull[episode] ||
          ((episode == ThroughputEpisode || episode == PacedThroughputEpisode) && lane == 0)) begin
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
    origin_queue.delete();
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_queue[lane].delete();
      descrambler[lane] = '1;
      frames[lane] = 0;
      expect_kind[lane] = ExpectIdle;
      expect_payload[lane] = idle_payload(1'b0);
      needs_idle[lane] = 1'b0;
      pace_count[lane] = PaceFree;
      last_forward[lane] = NumInputs - 1;
    end
    for (int index = 0; index < NumInputs; index++) offers[index].delete();
    stream_size.delete();
    stream_taken.delete();
    stream_code.delete();
    stream_source.delete();
    last_source = 1'b0;
    previous_source = 1'b0;
    quiet_cycles = 0;
    apply_wait = 0;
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

  // Pauses of the merge episodes
  function automatic logic quiet_phase();
    return episode_merge[episode] && episode_running &&
        (episode_cycle % QuietSpacing >= QuietStart) &&
        (episode_cycle % QuietSpacing < QuietStart + QuietLength);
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
              source_field: pending[0].source_field,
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
        origin_queue.push_back(episode_merge[episode] ? 2'($urandom) : 2'd0);
      end
      readback_valid <= (readback_queue.size() > 0);
      if (readback_queue.size() > 0) begin
        readback <= readback_queue[0];
        readback_origin <= origin_queue[0];
      end

      // Merge inputs, each offering its oldest payload or cut in turn, as
      // the receivers do. Payloads are offered only under the active source
      // field, and the active enables and lanes move now and then.
      for (int index = 0; index < NumInputs; index++) begin
        if ((offers[index].size() < ForwardQueueLimit) && (($urandom % 100) < offer_percent[index])) begin
          offer_t offer;
          offer.lane = input_lane[index];
          offer.is_cut = (($urandom % 100) < cut_percent) &&
              ((offers[index].size() == 0) || !offers[index][$].is_cut);
          offer.data = {$urandom, $urandom};
          offer.data[62:61] = 2'(index + 1);
          if (offer.is_cut) offer.data = '0;
          offers[index].push_back(offer);
        end
        if (episode_merge[episode] && (($urandom % 700) == 0)) begin
          input_enable[index] = !input_enable[index];
        end
        if (episode_merge[episode] && (($urandom % 900) == 0)) begin
          input_lane[index] = $urandom % NumLanes;
        end
        merge_enable[index] <= input_enable[index];
        merge_lane[index] <= LaneSelectWidth'(input_lane[index]);
        forward_valid[index] <= 1'b0;
        cut_valid[index] <= '0;
        forward_payload[index] <= {$urandom, $urandom};
        forward_lane[index] <= LaneSelectWidth'($urandom);
        if (offers[index].size() > 0) begin
          if (offers[index][0].is_cut) begin
            cut_valid[index] <= NumLanes'(1) << offers[index][0].lane;
          end else if (active_source_field) begin
            forward_valid[index] <= 1'b1;
            forward_payload[index] <= offers[index][0].data;
            forward_lane[index] <= LaneSelectWidth'(offers[index][0].lane);
          end
        end
      end
      if (episode_merge[episode] && (($urandom % 1500) == 0)) begin
        data_pace <= DataPaceWidth'($urandom % 7);
      end

      // Monitor counters
      for (int index = 0; index < NumMonitorCountersMerge; index++) begin
        if (($urandom % 4) == 0) monitor_values[index] <= $urandom;
      end

      // Pauses: the source field register is written while nothing is on
      // its way to the framer
      own_quiet <= quiet_phase() && (pending.size() == 0) && !(in_valid && !input_taken);
      if (quiet_phase() && (episode_cycle % QuietSpacing == QuietStart + QuietWrite)) begin
        source_register <= !source_register;
        last_source = !source_register;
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
    logic own_data;
    string where;

    where = $sformatf("episode %0d lane %0d frame %0d", episode, lane, frames[lane]);
    sync = lane_frame[lane][65:64];
    result = descramble(descrambler[lane], lane_frame[lane][63:0]);
    plain = result[PayloadWidth+ScramblerWidth-1:ScramblerWidth];
    descrambler[lane] = result[ScramblerWidth-1:0];
    own_data = 1'b0;

    case (expect_kind[lane])
      ExpectService: begin
        check(sync == SyncControl && plain == expect_payload[lane], $sformatf(
              "%s: service frame %b %h, expected %h", where, sync, plain, expect_payload[lane]));
        if (plain[63:56] == BlockReadback) readback_frames++;
        else monitor_frames++;
      end
      ExpectIdle: begin
        check(sync == SyncControl && plain == expect_payload[lane], $sformatf(
              "%s: frame %b %h where idle %h was due", where, sync, plain, expect_payload[lane]));
        idle_frames++;
      end
      ExpectCut: begin
        check(sync == SyncControl && plain == expect_payload[lane], $sformatf(
              "%s: frame %b %h where cut %h was due", where, sync, plain, expect_payload[lane]));
        cut_frames++;
      end
      ExpectForward: begin
        check(sync == SyncData && plain == expect_payload[lane], $sformatf(
              "%s: frame %b %h where forwarded payload %h was due",
              where,
              sync,
              plain,
              expect_payload[lane]
              ));
        forward_frames++;
      end
      default: begin
        if (sync == SyncData) begin
          payload_record_t record;
          data_frames++;
          seen_data = 1'b1;
          own_data  = 1'b1;
          if (lane_queue[lane].size() == 0) begin
            fail($sformatf("%s: data frame %h with no payload due on this lane", where, plain));
          end else begin
            record = lane_queue[lane].pop_front();
            check(plain == record.data, $sformatf(
                  "%s: data %h, expected %h of stream %0d", where, plain, record.data, record.stream
                  ));
            check(active_lanes == record.code && active_source_field == record.source_field,
                  $sformatf(
                  "%s: stream %0d of code %0d source field %0d sent while %0d lanes and %0d are active",
                  where,
                  record.stream,
                  record.code,
                  record.source_field,
                  active_lanes,
                  active_source_field
                  ));
            if (record.source_field) source_data_frames++;
            stream_taken[record.stream]++;
            payloads_left--;
          end
        end else begin
          check(sync == SyncControl && plain == expect_payload[lane], $sformatf(
                "%s: frame %b %h where data or idle %h was due",
                where,
                sync,
                plain,
                expect_payload[lane]
                ));
          idle_frames++;
          if ((episode == ThroughputEpisode || episode == PacedThroughputEpisode) && lane == 0 &&
              seen_data && pending.size() > 0) begin
            throughput_idles++;
          end
        end
      end
    endcase
    pace_count[lane] = own_data ? 0 : (pace_count[lane] < PaceFree) ? pace_count[lane] + 1 : PaceFree;
    frames[lane]++;
  endfunction

  // A lane carries data when it is active in the lane count or an enabled input names it
  function automatic logic carries_data(input int lane);
    if (lane < lane_count(active_lanes)) return 1'b1;
    for (int index = 0; index < NumInputs; index++) begin
      if (merge_enable[index] && int'(merge_lane[index]) == lane) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Monitor rotation: counters 0 to 20, or 0 to 32 while any input is enabled
  function automatic int next_counter(input int counter);
    if (counter == NumMonitorCounters - 1 && merge_enable == '0) begin
      own_wraps++;
      return 0;
    end
    if (counter == NumMonitorCountersMerge - 1) begin
      merge_wraps++;
      return 0;
    end
    return counter + 1;
  endfunction

  // Expect the next frame of a lane, chosen at this pull: a service frame if
  // due, an owed cut, an idle frame owed to a layout change, a forwarded
  // payload in round robin, the lane's own payload under the data pace, idle
  function automatic void decide_frame(input int lane, inout logic readback_granted);
    int   requests;
    int   chosen;
    logic layout;
    layout = active_source_field;
    expect_payload[lane] = idle_payload(layout);
    if (take_position(lane)) begin
      expect_kind[lane] = ExpectService;
      if (readback_valid && !readback_granted && carries_data(lane)) begin
        readback_granted = 1'b1;
        expect_payload[lane] = readback_payload(readback, readback_origin, layout);
        if (lane >= lane_count(active_lanes)) merge_lane_readbacks++;
        if (readback_origin != '0) origin_readbacks++;
      end else begin
        if (readback_valid && !readback_granted) withheld_readbacks++;
        expect_payload[lane] = monitor_payload(monitor_next, monitor_values[monitor_next], layout);
        if (monitor_next >= NumMonitorCounters) merge_counters++;
        monitor_next = next_counter(monitor_next);
      end
      return;
    end

    chosen = -1;
    for (int index = NumInputs - 1; index >= 0; index--) begin
      if (cut_valid[index][lane]) chosen = index;
    end
    if (chosen >= 0) begin
      expect_kind[lane] = ExpectCut;
      expect_payload[lane] = cut_payload(chosen + 1);
      expect_cut_take[chosen][lane] = 1'b1;
      return;
    end

    if (needs_idle[lane]) begin
      expect_kind[lane] = ExpectIdle;
      needs_idle[lane]  = 1'b0;
      layout_idles++;
      return;
    end

    requests = 0;
    for (int step = 1; step <= NumInputs; step++) begin
      int index;
      index = (last_forward[lane] + step) % NumInputs;
      if (forward_valid[index] && int'(forward_lane[index]) == lane) begin
        requests++;
        if (chosen < 0) chosen = index;
      end
    end
    if (chosen >= 0) begin
      if (requests > 1) contended_forwards++;
      expect_kind[lane] = ExpectForward;
      expect_payload[lane] = forward_payload[chosen];
      expect_forward_pop[chosen] = 1'b1;
      last_forward[lane] = chosen;
      return;
    end

    if (data_pace >= 2 && pace_count[lane] < int'(data_pace) - 1) begin
      expect_kind[lane] = ExpectIdle;
      if (lane_queue[lane].size() > 0) paced_idles++;
      return;
    end
    expect_kind[lane] = ExpectDataOrIdle;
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

      // Lane count and source field change only after every earlier payload
      // has left, and a source field change owes an idle frame on every lane
      // A source field change with no payload of the chip's own left is the
      // register applied after a quiet time
      if (active_source_field != previous_source) begin
        layout_changes++;
        for (int lane = 0; lane < NumLanes; lane++) needs_idle[lane] = 1'b1;
      end
      if (active_source_field != previous_source && payloads_left == 0) begin
        quiet_applies++;
        check(quiet_cycles > QuietApplyCycles && active_source_field == source_register, $sformatf(
              "episode %0d: source field %0d applied after %0d quiet cycles, register %0d",
              episode,
              active_source_field,
              quiet_cycles,
              source_register
              ));
      end else if (active_lanes != previous_active || active_source_field != previous_source) begin
        lane_changes++;
        while (oldest_open_stream < next_stream &&
               stream_taken[oldest_open_stream] == stream_size[oldest_open_stream]) begin
          oldest_open_stream++;
        end
        check(
            oldest_open_stream < next_stream && stream_code[oldest_open_stream] == active_lanes
              && stream_source[oldest_open_stream] == active_source_field,
            $sformatf(
            "episode %0d: lane code %0d source field %0d active before earlier streams left",
            episode,
            active_lanes,
            active_source_field
            ));
      end
      previous_active = active_lanes;
      previous_source = active_source_field;
      quiet_cycles = (own_quiet && payloads_left == 0 && !in_valid) ? quiet_cycles + 1 : 0;
      apply_wait = (quiet_cycles > 0 && source_register != active_source_field) ? apply_wait + 1 : 0;
      check(apply_wait < QuietApplyLimit, $sformatf(
            "episode %0d: source field register %0d not applied after %0d quiet cycles",
            episode,
            source_register,
            apply_wait
            ));

      // Frames taken, then the frames chosen, lowest lane first
      if (first_cycle && lane_ready != '0) first_cycle_pulls++;
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (lane_ready[lane]) check_frame(lane);
      end

      readback_granted = 1'b0;
      expect_forward_pop = '0;
      expect_cut_take = '0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (lane_ready[lane]) decide_frame(lane, readback_granted);
      end
      check(readback_pop == readback_granted, $sformatf(
            "episode %0d: readback pop %b, expected %b", episode, readback_pop, readback_granted));
      check(forward_pop == expect_forward_pop, $sformatf(
            "episode %0d: forward pops %b, expected %b", episode, forward_pop, expect_forward_pop));
      check(cut_take == expect_cut_take, $sformatf(
            "episode %0d: cut takes %b, expected %b", episode, cut_take, expect_cut_take));
      if (readback_granted) begin
        void'(readback_queue.pop_front());
        void'(origin_queue.pop_front());
      end
      for (int index = 0; index < NumInputs; index++) begin
        if (expect_forward_pop[index] || (expect_cut_take[index] != '0)) begin
          void'(offers[index].pop_front());
        end
      end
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
    readback_origin = '0;
    forward_valid = '0;
    cut_valid = '0;
    merge_enable = '0;
    source_register = 1'b0;
    own_quiet = 1'b0;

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
      if (pending.size() < 8 && cycles < EpisodeCycles && !quiet_phase()) add_stream();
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
    readback_origin = '0;
    data_pace = '0;
    source_register = 1'b0;
    own_quiet = 1'b0;
    forward_valid = '0;
    forward_payload = '0;
    forward_lane = '0;
    cut_valid = '0;
    merge_enable = '0;
    merge_lane = '0;
    service_ratio = ResetServiceRatio;
    for (int index = 0; index < NumMonitorCountersMerge; index++) monitor_values[index] = $urandom;
    repeat (4) @(negedge clk);

    for (episode = 0; episode < Episodes; episode++) begin
      run_episode();
      $display("episode %0d ratio %0d: %0d data, %0d idle, %0d readback, %0d monitor frames",
               episode, episode_ratio[episode], data_frames, idle_frames, readback_frames,
               monitor_frames);
    end

    $display("merging: %0d forwarded, %0d cut, %0d contended, %0d paced idles, %0d layout idles",
             forward_frames, cut_frames, contended_forwards, paced_idles, layout_idles);
    $display(
        "merging: %0d layout changes, %0d source-field data, %0d readbacks withheld, %0d on merge lanes, %0d with origin",
        layout_changes, source_data_frames, withheld_readbacks, merge_lane_readbacks,
        origin_readbacks);
    $display("monitor rotation: %0d merge counters, %0d wraps at 20, %0d wraps at 32",
             merge_counters, own_wraps, merge_wraps);
    $display("source field register applied %0d times without data", quiet_applies);
    if (forward_frames == 0 || cut_frames == 0 || contended_forwards == 0 || paced_idles == 0 ||
        layout_idles == 0 || layout_changes == 0 || source_data_frames == 0 ||
        withheld_readbacks == 0 || merge_lane_readbacks == 0 || origin_readbacks == 0 ||
        merge_counters == 0 || own_wraps == 0 || merge_wraps == 0 || quiet_applies == 0) begin
      fail("a merging check never ran");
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
