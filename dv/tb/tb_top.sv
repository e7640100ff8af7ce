// Chip testbench: the scenario drives nd_top and the reference model judges every frame.
// The command, front-end and serializer models below follow the chip's port rules,
// and every symbol, discriminator change, lock change, injection and taken frame
// is reported to the model over DPI.

`include "nd_assert.svh"

`ifndef TB_ROWS
`define TB_ROWS 16
`endif
`ifndef TB_COLS
`define TB_COLS 16
`endif

// Chain stage and token state of the core that a token_upset line of the
// scenario upsets, core column 1 and core row 1, which every build size has
`ifndef TB_TOKEN_CHAIN
`define TB_TOKEN_CHAIN tb_top.u_dut.u_matrix.gen_column[1].u_column.gen_core[1].u_core.u_ctrl.u_chain
`endif
`ifndef TB_TOKEN_STATE
`define TB_TOKEN_STATE `TB_TOKEN_CHAIN.holding_q
`endif
`ifndef TB_TOKEN_COLUMN
`define TB_TOKEN_COLUMN 1
`endif

module tb_top;

  import nd_pkg::*;

  localparam int unsigned Rows = `TB_ROWS;
  localparam int unsigned Cols = `TB_COLS;
  localparam int unsigned Pixels = Rows * Cols;
  localparam int unsigned ResetCycles = 4;
  // Rising edges from rst_ni rising to the internal release
  localparam int unsigned ReleaseEdges = 17;
  localparam int unsigned TakeLimit = 2000;
  localparam longint SymbolCrossings = longint'(CrossingsPerSymbol);
  localparam int unsigned ChangePhaseShift = 20;
  localparam int unsigned SamplePhase = 8;
  // Crossing edge to the count of its sums in the monitor counters
  localparam int unsigned SumCountCycles = 19;
  // Strobe of a matrix read of a disabled column or outside the matrix to its
  // READBACK_DROPPED count, at most
  localparam int unsigned DisabledDropCycles = 16;
  // Strobe of a matrix read or COL_ENABLE write to the crossing edge that applies its word,
  // two crossings later, and the last cycle in which the drops it causes may count: 19
  // cycles after that edge for a full readback store, and 19 cycles after the edge that
  // applies the resync, at most two crossings later, for an enable change
  localparam int unsigned WordEdgeCycles = 2 * CyclesPerCrossing + SamplePhase;
  localparam int unsigned StoreDropCycles = 19;
  localparam int unsigned ResyncDropCycles = 2 * CyclesPerCrossing + 19;
  // Lane scrambler x^58 + x^39 + 1
  localparam int unsigned ScramblerTapLow = 38;
  localparam int unsigned ScramblerTapHigh = 57;

  // Generator
  import "DPI-C" function int nd_stim_open(
    input string path,
    input int rows,
    input int cols,
    input int run_seed
  );
  import "DPI-C" function int nd_stim_value(input string name);
  import "DPI-C" function int nd_stim_symbol(input longint crossing);
  import "DPI-C" function int nd_stim_lock(input longint crossing);
  import "DPI-C" function int nd_stim_reset(input longint crossing);
  import "DPI-C" function int nd_stim_hold(input longint crossing);
  import "DPI-C" function int nd_stim_phase(
    input longint crossing,
    input int what
  );
  import "DPI-C" function int nd_stim_changes(input longint crossing);
  import "DPI-C" function int nd_stim_change(input int index);
  import "DPI-C" function int nd_stim_cycle_changes(input longint crossing);
  import "DPI-C" function int nd_stim_cycle_change(input int index);
  import "DPI-C" function void nd_stim_inject(
    input longint crossing,
    input int pixel
  );
  import "DPI-C" function void nd_stim_summary();

  // Reference model
  import "DPI-C" function void tb_model_init(
    input int rows,
    input int cols,
    input int chip_id
  );
  import "DPI-C" function void tb_model_reset(input longint crossing);
  import "DPI-C" function void tb_model_reset_release(input longint crossing);
  import "DPI-C" function void tb_model_lock(
    input longint crossing,
    input int lock
  );
  import "DPI-C" function void tb_model_lock_exact(
    input longint crossing,
    input longint effect,
    input int lock
  );
  import "DPI-C" function void tb_model_strobe_late(
    input longint crossing,
    input int cycles
  );
  import "DPI-C" function void tb_model_symbol(
    input longint crossing,
    input int symbol
  );
  import "DPI-C" function void tb_model_disc(
    input longint crossing,
    input int pixel,
    input int value
  );
  import "DPI-C" function int tb_memory_check(input longint crossing);
  import "DPI-C" function int tb_model_disc_phase(
    input longint crossing,
    input int phase,
    input int pixel,
    input int value
  );
  import "DPI-C" function void tb_model_inject_level(
    input longint crossing,
    input int phase,
    input int pixel,
    input int level
  );
  import "DPI-C" function void tb_model_frame(
    input int lane,
    input int sync,
    input longint unsigned payload,
    input longint crossing
  );
  import "DPI-C" function int tb_model_finish();
  import "DPI-C" function longint tb_model_checks();
  import "DPI-C" function void tb_model_stats();
  import "DPI-C" function void tb_model_trim(
    input longint crossing,
    input int pixel,
    input int value
  );
  import "DPI-C" function void tb_model_option(
    input string name,
    input int value
  );
  import "DPI-C" function void tb_model_upset(
    input longint crossing,
    input int column
  );
  import "DPI-C" function void tb_model_register_upset(input longint crossing);
  import "DPI-C" function int tb_model_disabled_reads();
  import "DPI-C" function int tb_model_matrix_reads();
  import "DPI-C" function int tb_model_enable_writes();

  // Chip ports
  logic clk;
  logic rst_n;
  logic [ChipIdWidth-1:0] chip_id;
  logic [SymbolWidth-1:0] cmd_symbol;
  logic cmd_valid;
  logic cmd_lock;
  logic [Pixels-1:0] disc;
  logic [TrimWidth*Pixels-1:0] trim;
  logic [Pixels-1:0] inject;
  logic [NumLanes-1:0][FrameWidth-1:0] lane_frame;
  logic [NumLanes-1:0] lane_valid;
  logic [NumLanes-1:0] lane_ready;

`ifdef TB_STANDIN
  tb_loopback #(
      .ROWS(Rows),
      .COLS(Cols)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .chip_id_i   (chip_id),
      .cmd_symbol_i(cmd_symbol),
      .cmd_valid_i (cmd_valid),
      .cmd_lock_i  (cmd_lock),
      .disc_i      (disc),
      .trim_o      (trim),
      .inject_o    (inject),
      .lane_frame_o(lane_frame),
      .lane_valid_o(lane_valid),
      .lane_ready_i(lane_ready)
  );
`else
  nd_top #(
      .ROWS(Rows),
      .COLS(Cols)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .chip_id_i    (chip_id),
      .cmd_symbol_i (cmd_symbol),
      .cmd_valid_i  (cmd_valid),
      .cmd_lock_i   (cmd_lock),
      .disc_i       (disc),
      .trim_o       (trim),
      .inject_o     (inject),
      .lane_frame_o (lane_frame),
      .lane_valid_o (lane_valid),
      .lane_ready_i (lane_ready),
      .merge_frame_i('0),
      .merge_valid_i('0),
      .merge_lock_i ('0)
  );
`endif

  // Clock, 480 MHz
  initial begin
    clk = 1'b0;
    forever #1.042 clk = !clk;
  end

  // Run state shared by the processes below
  longint crossing;
  longint cycle;
  longint crossing_cycle;
  longint last_data_cycle;
  longint last_take_cycle;
  longint frames[NumLanes];
  longint data_frames[NumLanes];
  longint injections;
  int errors;
  int pace_x100;
  int jitter_pct;
  int stall_permille;
  int stall_max;
  int max_cycles;
  int quiet;
  int end_crossing;
  bit started;
  bit upset_done;
  logic [NumLanes-1:0] hold;
  int cycles_since_release;
  int frame_dump;
  int check_trim;
  logic [TrimWidth*Pixels-1:0] trim_checked;
  bit lock_forced;
  longint late_crossing;
  int late_cycles;
  realtime frames_logged_at;
  logic [63:0] flipped_value;
  int register_upsets_done;

  // Monitor frames timed to the cycle of their choice
  int monitor_timing;
  logic [ScramblerWidth-1:0] descrambler[NumLanes];
  longint choice_cycle[NumLanes];
  longint strobe_cycle;
  logic [Pixels-1:0] sampled_disc;
  longint edge_cycles[$];
  int edge_hits[$];
  longint drop_strobes[$];
  int drops_known;
  int stored_frames;
  int stored_frames_at_count;
  int stored_frames_after_count;
  int dropped_frames;
  int dropped_frames_at_bound;
  longint drop_latest_missing;
  longint drop_earliest_seen;
  int matrix_reads_known;
  int enable_writes_known;
  longint drop_window_start[$];
  longint drop_window_end[$];
  string drop_window_kind[$];
  longint drop_frame_keys[$];

  // Serializer models
  int credit[NumLanes];
  int threshold[NumLanes];
  int stall_left[NumLanes];
  logic [NumLanes-1:0] want;
  logic [Pixels-1:0] inject_seen;

  function automatic int next_threshold();
    int spread;
    spread = pace_x100 * jitter_pct / 100;
    if (spread == 0) return pace_x100;
    return pace_x100 - spread + int'($urandom_range(2 * spread, 0));
  endfunction

  assign lane_ready = lane_valid & want;

  always @(posedge clk) begin
    if (started) begin
      cycle <= cycle + 1;

      if (monitor_timing != 0) track_timing();

      // Frames taken in the cycle that ends here
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (lane_valid[lane] && lane_ready[lane]) begin
          if (monitor_timing != 0) begin
            time_monitor_frame(lane, lane_frame[lane][FrameWidth-1:PayloadWidth],
                               lane_frame[lane][PayloadWidth-1:0]);
            choice_cycle[lane] = cycle;
          end
          tb_model_frame(lane, int'(lane_frame[lane][FrameWidth-1:PayloadWidth]),
                         lane_frame[lane][PayloadWidth-1:0], crossing);
          if (frame_dump != 0)
            $fdisplay(
                frame_dump,
                "%0d %0d %0d %0d %h",
                crossing,
                cycle,
                lane,
                lane_frame[lane][FrameWidth-1:PayloadWidth],
                lane_frame[lane][PayloadWidth-1:0]
            );
          frames[lane]++;
          last_take_cycle = cycle;
          if (lane_frame[lane][FrameWidth-1:PayloadWidth] == SyncData) begin
            data_frames[lane]++;
            last_data_cycle = cycle;
          end
          credit[lane] -= threshold[lane];
          threshold[lane] = next_threshold();
        end
      end
      frames_logged_at = $realtime;

      // Pull pace, stalls and holds
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (credit[lane] < threshold[lane]) credit[lane] += 100;
        if (stall_left[lane] > 0) begin
          stall_left[lane]--;
        end else if (stall_permille > 0 && $urandom_range(999, 0) < stall_permille) begin
          stall_left[lane] = 1 + $urandom_range(stall_max - 1, 0);
        end
        want[lane] <= !hold[lane] && stall_left[lane] == 0 &&
            (pace_x100 == 0 || credit[lane] + 100 >= threshold[lane]);
      end

      // Analog injection, answered by the front end two crossings later. The
      // level seen here is that of the cycle that ends at this edge.
      if ((inject ^ inject_seen) != '0) begin
        for (int pixel = 0; pixel < Pixels; pixel++) begin
          if (inject[pixel] != inject_seen[pixel]) begin
            tb_model_inject_level(crossing, int'(cycle - crossing_cycle - 1), pixel,
                                  int'(inject[pixel]));
          end
          if (inject[pixel] && !inject_seen[pixel]) begin
            nd_stim_inject(crossing, pixel);
            injections++;
          end
        end
      end
      inject_seen <= inject;

      // Reset behaviour at the lanes
      if (!rst_n || cycles_since_release < ReleaseEdges) begin
        if (lane_valid != '0) begin
          $error("lane_valid_o is %b in reset, %0d cycles after rst_ni rose", lane_valid,
                 cycles_since_release);
          errors++;
        end
      end else if (cycles_since_release == ReleaseEdges && lane_valid != '1) begin
        $error("lane_valid_o is %b in the first cycle after reset", lane_valid);
        errors++;
      end
      if (rst_n && cycles_since_release < ReleaseEdges && inject != '0) begin
        $error("inject_o is high %0d cycles after rst_ni rose, before the internal release",
               cycles_since_release);
        errors++;
      end
      cycles_since_release <= rst_n ? cycles_since_release + 1 : 0;
      if (rst_n && $isunknown(lane_valid)) begin
        $error("lane_valid_o is unknown: %b", lane_valid);
        errors++;
      end

      // Watchdog
      if (cycle > longint'(max_cycles)) begin
        $error("watchdog: %0d cycles run, the limit of the scenario", cycle);
        errors++;
        finish_run();
      end
      if (!rst_n || hold != '0) last_take_cycle = cycle;
      if (cycle - last_take_cycle > longint'(TakeLimit) + longint'(pace_x100 / 2 + 20 * stall_max)) begin
        $error("watchdog: no frame taken for %0d cycles", cycle - last_take_cycle);
        errors++;
        finish_run();
      end
    end
  end

  // Monitor frame timing
  // A lane fixes the content of a service frame at the take before it, so every
  // frame is timed by the cycle of that take. Counts made in a cycle show only
  // in frames chosen after it.
  task automatic track_timing();
    int hits;
    int reads;

    if (!rst_n) begin
      if (strobe_cycle >= 0) begin
        $error("tb: monitor_timing needs a run without a reset after the first");
        errors++;
      end
      for (int lane = 0; lane < NumLanes; lane++) begin
        descrambler[lane]  = '1;
        choice_cycle[lane] = -1;
      end
      strobe_cycle = -1;
      sampled_disc = disc;
      edge_cycles.delete();
      edge_hits.delete();
      drop_strobes.delete();
      drops_known = 0;
      matrix_reads_known = 0;
      enable_writes_known = 0;
      drop_window_start.delete();
      drop_window_end.delete();
      drop_window_kind.delete();
      drop_frame_keys.delete();
      return;
    end

    // Matrix reads and enable writes, which the model takes as their symbols arrive
    if (cmd_valid) begin
      strobe_cycle = cycle;
      reads = tb_model_matrix_reads();
      if (reads > matrix_reads_known) begin
        matrix_reads_known = reads;
        if (tb_model_disabled_reads() > drops_known) begin
          drop_window_start.push_back(cycle);
          drop_window_end.push_back(cycle + DisabledDropCycles);
          drop_window_kind.push_back("read dropped at its command");
        end else begin
          drop_window_start.push_back(cycle + WordEdgeCycles);
          drop_window_end.push_back(cycle + WordEdgeCycles + StoreDropCycles);
          drop_window_kind.push_back("read at a full store");
        end
      end
      if (tb_model_enable_writes() > enable_writes_known) begin
        enable_writes_known = tb_model_enable_writes();
        drop_window_start.push_back(cycle + WordEdgeCycles);
        drop_window_end.push_back(cycle + WordEdgeCycles + ResyncDropCycles);
        drop_window_kind.push_back("column enable change");
      end
      reads = tb_model_disabled_reads();
      for (; drops_known < reads; drops_known++) drop_strobes.push_back(cycle);
    end

    // Leading edges at the crossing sample
    if (strobe_cycle >= 0 && (cycle - strobe_cycle) % CyclesPerCrossing == SamplePhase) begin
      hits = $countones(disc & ~sampled_disc);
      sampled_disc = disc;
      if (hits > 0) begin
        edge_cycles.push_back(cycle);
        edge_hits.push_back(hits);
      end
    end
  endtask

  function automatic logic [PayloadWidth-1:0] descramble(input int lane,
                                                         input logic [PayloadWidth-1:0] scrambled);
    logic [PayloadWidth-1:0] plain;
    for (int b = 0; b < PayloadWidth; b++) begin
      plain[b] = scrambled[b] ^ descrambler[lane][ScramblerTapLow] ^
          descrambler[lane][ScramblerTapHigh];
      descrambler[lane] = {descrambler[lane][ScramblerWidth-2:0], scrambled[b]};
    end
    return plain;
  endfunction

  task automatic time_monitor_frame(input int lane, input logic [SyncWidth-1:0] sync,
                                    input logic [PayloadWidth-1:0] payload);
    logic [PayloadWidth-1:0] plain;
    longint chosen;
    int index;
    longint value;
    longint expected;
    longint counting;
    longint low;
    longint high;

    plain  = descramble(lane, payload);
    chosen = choice_cycle[lane];
    if (chosen < 0 || sync != SyncControl || plain[PayloadWidth-1-:BlockTypeWidth] != BlockMonitor)
      return;
    index = {plain[MonitorIndexTopBit], plain[MonitorIndexLowBit+:5]};
    value = longint'(plain[MonitorWidth-1:0]);

    if (index == MonHitsStored && monitor_timing[0]) begin
      expected = 0;
      counting = 0;
      foreach (edge_cycles[i]) begin
        if (edge_cycles[i] + SumCountCycles < chosen) expected += edge_hits[i];
        if (edge_cycles[i] + SumCountCycles == chosen) begin
          stored_frames_at_count++;
          counting = edge_hits[i];
        end
        if (edge_cycles[i] + SumCountCycles + 1 == chosen) stored_frames_after_count++;
      end
      stored_frames++;
      if (value != expected) begin
        $error(
            "tb: HITS_STORED %0d on lane %0d chosen in cycle %0d, expected %0d, the hits of the crossing edges more than %0d cycles before (%0d hits are counted in that cycle)",
            value, lane, chosen, expected, SumCountCycles, counting);
        errors++;
      end
    end
    if (index == MonReadbackDropped && monitor_timing[2])
      drop_frame_keys.push_back((chosen << MonitorWidth) | value);
    if (index == MonReadbackDropped && monitor_timing[1]) begin
      low  = 0;
      high = 0;
      foreach (drop_strobes[i]) begin
        if (drop_strobes[i] + DisabledDropCycles < chosen) low++;
        if (drop_strobes[i] < chosen) high++;
        if (drop_strobes[i] + DisabledDropCycles + 1 == chosen) dropped_frames_at_bound++;
      end
      dropped_frames++;
      if (value < low || value > high) begin
        $error(
            "tb: READBACK_DROPPED %0d on lane %0d chosen in cycle %0d, expected %0d to %0d from the reads dropped at their command",
            value, lane, chosen, low, high);
        errors++;
      end

      // Delays seen, for the log only
      if (value < high && value >= 0 && value < drop_strobes.size() &&
          chosen - drop_strobes[value] > drop_latest_missing)
        drop_latest_missing = chosen - drop_strobes[value];
      if (value > 0 && value <= drop_strobes.size() &&
          chosen - drop_strobes[value-1] < drop_earliest_seen)
        drop_earliest_seen = chosen - drop_strobes[value-1];
    end
  endtask

  // READBACK_DROPPED may rise between two frames, in the order of their choices, only where
  // a drop may count between them
  task automatic check_drop_windows();
    longint previous_cycle;
    longint previous_value;
    longint chosen;
    longint value;
    int rises;
    longint after;
    longint after_least;
    longint after_most;
    bit allowed;

    drop_frame_keys.sort();
    previous_cycle = -1;
    previous_value = 0;
    rises = 0;
    foreach (drop_frame_keys[i]) begin
      chosen = drop_frame_keys[i] >> MonitorWidth;
      value  = drop_frame_keys[i] & ((longint'(1) << MonitorWidth) - 1);
      if (value < previous_value) begin
        $error("tb: READBACK_DROPPED fell from %0d to %0d in frames chosen in cycles %0d and %0d",
               previous_value, value, previous_cycle, chosen);
        errors++;
      end else if (value > previous_value) begin
        rises++;
        allowed = 1'b0;
        foreach (drop_window_start[w]) begin
          if (drop_window_start[w] < chosen && drop_window_end[w] >= previous_cycle) begin
            allowed = 1'b1;
            $display(
                "tb: READBACK_DROPPED rose to %0d between frames chosen in cycles %0d and %0d, inside the bound of a %s from cycle %0d to %0d",
                value, previous_cycle, chosen, drop_window_kind[w], drop_window_start[w],
                drop_window_end[w]);
          end
        end
        if (!allowed || chosen == previous_cycle) begin
          $error(
              "tb: READBACK_DROPPED rose from %0d to %0d between frames chosen in cycles %0d and %0d, where no drop may count",
              previous_value, value, previous_cycle, chosen);
          errors++;
        end
      end
      previous_cycle = chosen;
      previous_value = value;
    end

    // A late count shows only in the first frame chosen after its bound
    after_least = -1;
    after_most  = -1;
    foreach (drop_window_end[w]) begin
      foreach (drop_frame_keys[i]) begin
        after = (drop_frame_keys[i] >> MonitorWidth) - drop_window_end[w];
        if (after > 0) begin
          if (after_least < 0 || after < after_least) after_least = after;
          if (after > after_most) after_most = after;
          break;
        end
      end
    end
    $display(
        "tb: READBACK_DROPPED rose %0d times in %0d frames, against %0d drop bounds, each followed by a frame chosen %0d to %0d cycles after its last cycle",
        rises, drop_frame_keys.size(), drop_window_end.size(), after_least, after_most);
    if (rises == 0) begin
      $error("tb: no READBACK_DROPPED count was seen against the bounds");
      errors++;
    end
  endtask

  // Handshake and reset rules of the lanes
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_check
    `ND_ASSERT_HANDSHAKE(frame_held, lane_valid[lane], lane_ready[lane], lane_frame[lane], clk,
                         rst_n)
  end
  `ND_ASSERT_KNOWN(inject_known, inject, clk, rst_n)
  `ND_ASSERT(inject_low_in_reset, !rst_n |-> inject == '0, clk, 1'b1)

  // Token upset
  // From the scenario's crossing on, the first time the core holds a token its
  // token state is cleared between two clock edges, as an upset would, so the
  // token it held is lost. The core's own assertions see an illegal state until
  // the column is resynced, so they are off from the upset until the second
  // bound and the resync must have run, and on again after that.
`ifdef TB_NETLIST
  // A netlist keeps no token register by name
  initial begin : token_upset_refused
    wait (started);
    if (nd_stim_value("token_upset") >= 0) begin
      $error("tb: token_upset needs the RTL, and this run is on a netlist");
      errors++;
    end
  end
`elsif TB_CORE_BLOCK
  // A core built as a separate block hides its registers from the testbench
  initial begin : token_upset_refused
    wait (started);
    if (nd_stim_value("token_upset") >= 0) begin
      $error("tb: token_upset needs the core's registers, and this build keeps them in a block");
      errors++;
    end
  end
`elsif TB_STANDIN
`else
  initial begin : token_upset
    int upset_crossing;
    int settle_cycles;
    wait (started);
    upset_crossing = nd_stim_value("token_upset");
    if (upset_crossing >= 0) begin
      settle_cycles = nd_stim_value("build_timeout") + 64 * nd_stim_value("resync_bound") +
          64 * CyclesPerCrossing;
      wait (crossing >= longint'(upset_crossing));
      do @(negedge clk); while (`TB_TOKEN_STATE !== 1'b1 || !rst_n);
`ifdef VERILATOR
      // This simulator ignores the scope of $assertoff, so every assertion of
      // the chip is off until the $asserton below, not just those of this chain
      $display("tb: Verilator turns off every assertion until the upset core's are on again");
`endif
      $assertoff(0, `TB_TOKEN_CHAIN);
      force `TB_TOKEN_STATE = 1'b0;
      #0.1 release `TB_TOKEN_STATE;
      tb_model_upset(crossing, `TB_TOKEN_COLUMN);
      $display("tb: token state of core column %0d upset in crossing %0d (cycle %0d)",
               `TB_TOKEN_COLUMN, crossing, cycle);
      upset_done = 1'b1;
      repeat (settle_cycles) @(posedge clk);
      $asserton(0, `TB_TOKEN_CHAIN);
      $display("tb: assertions of the upset core on again in crossing %0d", crossing);
    end
  end
`endif

  // Memory watch
  // A table of the model that grows faster than the items handed to it fails
  // the run at the next sample, rather than filling the machine's memory.
  initial begin : memory_watch
    int every;
    wait (started);
    every = nd_stim_value("memory_watch");
    if (every > 0) begin
      forever begin
        repeat (every * CyclesPerCrossing) @(posedge clk);
        if (tb_memory_check(crossing) != 0) begin
          $error("tb: the model's tables outgrew their bound in crossing %0d", crossing);
          errors++;
        end
      end
    end
  end

  // Register upsets
  // Each line flips one bit of one copy of a triplicated register between two
  // clock edges. The voter hides it and the next edge refreshes the copy, so
  // the chip must behave as without it and count one TMR_CORRECTIONS.
  `define TB_TMR_COPY(register, copy) \
  tb_top.u_dut.u_periphery.u_config.register.gen_copy[copy].u_copy.value_q
  `define TB_TMR_FLIP(register, copy) \
  begin \
    flipped_value = 64'(`TB_TMR_COPY(register, copy)) ^ (64'd1 << upset_bit); \
    force `TB_TMR_COPY(register, copy) = flipped_value[$bits(`TB_TMR_COPY(register, copy))-1:0]; \
    #0.1 release `TB_TMR_COPY(register, copy); \
  end
  `define TB_TMR_COPIES(register) \
  case (upset_copy) \
    0: `TB_TMR_FLIP(register, 0) \
    1: `TB_TMR_FLIP(register, 1) \
    default: `TB_TMR_FLIP(register, 2) \
  endcase
`ifdef TB_NETLIST
  // A netlist keeps no copy by name
  initial begin : register_upset_refused
    wait (started);
    if (nd_stim_value("register_upsets") > 0) begin
      $error("tb: register_upset needs the RTL, and this run is on a netlist");
      errors++;
    end
  end
`elsif TB_STANDIN
`else
  initial begin : register_upset
    int upset_crossing;
    int upset_address;
    int upset_copy;
    int upset_bit;
    wait (started);
    for (int index = 0; index < nd_stim_value("register_upsets"); index++) begin
      upset_crossing = nd_stim_value($sformatf("register_upset_crossing_%0d", index));
      upset_address = nd_stim_value($sformatf("register_upset_address_%0d", index));
      upset_copy = nd_stim_value($sformatf("register_upset_copy_%0d", index));
      upset_bit = nd_stim_value($sformatf("register_upset_bit_%0d", index));
      wait (crossing >= longint'(upset_crossing));
      repeat (CyclesPerCrossing / 2) @(posedge clk);
      do @(negedge clk); while (!rst_n);
      case (upset_address)
        1:  `TB_TMR_COPIES(u_latency)
        2:  `TB_TMR_COPIES(u_window)
        4:  `TB_TMR_COPIES(u_output_mode)
        6:  `TB_TMR_COPIES(u_service_ratio)
        7:  `TB_TMR_COPIES(u_build_timeout)
        9:  `TB_TMR_COPIES(u_column_enable)
        17: `TB_TMR_COPIES(u_pix_pair)
        20: `TB_TMR_COPIES(u_core_select)
        default: begin
          $error("tb: no triplicated register at address 0x%02x to upset", upset_address);
          errors++;
        end
      endcase
      tb_model_register_upset(crossing);
      register_upsets_done++;
      $display("tb: bit %0d of copy %0d of register 0x%02x flipped in crossing %0d (cycle %0d)",
               upset_bit, upset_copy, upset_address, crossing, cycle);
    end
  end
`endif
  `undef TB_TMR_COPIES
  `undef TB_TMR_FLIP
  `undef TB_TMR_COPY

  // Command and front-end models, one crossing at a time
  task automatic run_crossing(input longint number);
    int symbol;
    int count;
    int change;
    int lock;
    int cycle_count;
    logic [Pixels-1:0] disc_next;

    if (number % SymbolCrossings == 0 && number > 0 && nd_stim_reset(number) != 0) begin
      $display("tb: rst_ni pulsed before crossing %0d (cycle %0d)", number, cycle);
      wait_frames_logged();
      tb_model_reset(number - 1);
      rst_n <= 1'b0;
      repeat (ResetCycles) @(posedge clk);
      rst_n <= 1'b1;
      tb_model_reset_release(number - 1);
      repeat (ReleaseEdges) @(posedge clk);
    end

    if (number % SymbolCrossings == 0) start_phases(number);

    crossing <= number;
    crossing_cycle <= cycle;
    hold <= NumLanes'(nd_stim_hold(number));

    if (number % SymbolCrossings == 0) begin
      symbol = nd_stim_symbol(number);
      cmd_symbol <= SymbolWidth'(symbol);
      cmd_valid  <= 1'b1;
      tb_model_symbol(number, symbol);
    end

    // Discriminator changes
    // The changes are gathered first and driven with one nonblocking write,
    // because Verilator 5.052 keeps only the last of several nonblocking bit
    // writes to a wide vector made in one step of a timed task.
    count = nd_stim_changes(number);
    disc_next = disc;
    for (int index = 0; index < count; index++) begin
      change = nd_stim_change(index);
      disc_next[change/2] = change[0];
      tb_model_disc(number, change / 2, change % 2);
    end
    disc <= disc_next;
    cycle_count = nd_stim_cycle_changes(number);

    if (number % SymbolCrossings == 2 && !lock_forced) begin
      lock = nd_stim_lock(number);
      if (lock != int'(cmd_lock)) begin
        $display("tb: lock %0d from crossing %0d", lock, number);
        cmd_lock <= lock[0];
        tb_model_lock(number, lock);
      end
    end

    @(posedge clk);
    cmd_valid <= 1'b0;
    if (cycle_count == 0) begin
      repeat (CyclesPerCrossing - 1) @(posedge clk);
      if (number == late_crossing) repeat (late_cycles) @(posedge clk);
    end else begin
      drive_cycle_changes(number, cycle_count);
    end
    if (check_trim != 0) compare_trim(number);
  endtask

  // Discriminator changes after phase 0, one nonblocking write for each
  // phase that has any, for the same reason as above
  task automatic drive_cycle_changes(input longint number, input int count);
    int length;
    int index;
    int change;
    int pixel;
    int level;
    logic [Pixels-1:0] disc_next;

    length = CyclesPerCrossing + (number == late_crossing ? late_cycles : 0);
    index  = 0;
    for (int phase = 1; phase < length; phase++) begin
      if (index < count && (nd_stim_cycle_change(index) >> ChangePhaseShift) == phase) begin
        disc_next = disc;
        while (index < count) begin
          change = nd_stim_cycle_change(index);
          if ((change >> ChangePhaseShift) != phase) break;
          pixel = (change & ((1 << ChangePhaseShift) - 1)) / 2;
          level = change % 2;
          disc_next[pixel] = level[0];
          if (tb_model_disc_phase(number, phase, pixel, level) != 0) begin
            $error(
                "tb: the model has no per-cycle discriminator input for phase %0d of crossing %0d",
                phase, number);
            errors++;
          end
          index++;
        end
        disc <= disc_next;
      end
      @(posedge clk);
    end
    if (index < count) begin
      $error("tb: %0d discriminator changes fall after the %0d cycles of crossing %0d",
             count - index, length, number);
      errors++;
    end
  endtask

  // A reset made at a clock edge goes to the model after the frames taken at
  // that edge, which the chip sent before rst_ni fell and which belong to the
  // reset period that it ends. Both processes wake on the same edge in no
  // fixed order, so we wait for the frame process to have run.
  task automatic wait_frames_logged();
    wait (frames_logged_at == $realtime);
  endtask

  // Trim outputs, on every change and every 16 crossings
  task automatic compare_trim(input longint number);
    if (!rst_n || (trim === trim_checked && number % 16 != 0)) return;
    for (int pixel = 0; pixel < Pixels; pixel++) begin
      if ($isunknown(trim[TrimWidth*pixel+:TrimWidth])) begin
        $error("trim_o of pixel %0d is unknown in crossing %0d", pixel, number);
        errors++;
      end else begin
        tb_model_trim(number, pixel, int'(trim[TrimWidth*pixel+:TrimWidth]));
      end
    end
    trim_checked = trim;
  endtask

  // Resets and lock drops at a cycle offset, run beside the crossings. A
  // change is made 0.3 ns after a clock edge, well clear of the next one.
  task automatic phase_reset(input longint number, input int fall, input int rise,
                             input longint first);
    repeat (fall) @(posedge clk);
    #0.3 rst_n = 1'b0;
    if (fall > 0) begin
      tb_model_reset(number + longint'(fall / CyclesPerCrossing));
      tb_model_reset_release(first);
    end
    repeat (rise - fall) @(posedge clk);
    #0.3 rst_n = 1'b1;
  endtask

  task automatic phase_lock(input int fall, input int rise);
    repeat (fall) @(posedge clk);
    #0.3 cmd_lock = 1'b0;
    repeat (rise - fall) @(posedge clk);
    #0.3 cmd_lock = 1'b1;
    lock_forced = 1'b0;
  endtask

  task automatic start_phases(input longint number);
    int reset_fall;
    int reset_rise;
    longint first;
    int lock_fall;
    int lock_rise;
    longint lock_fall_effect;
    longint lock_rise_effect;

    // The forked tasks read these variables when they start, so none is
    // written again after its fork
    reset_fall = nd_stim_phase(number, 0);
    if (reset_fall >= 0) begin
      reset_rise = nd_stim_phase(number, 1);
      first = longint'(nd_stim_phase(number, 2));
      $display("tb: rst_ni low from cycle %0d to %0d of crossing %0d, first symbol at %0d",
               reset_fall, reset_rise, number, first);
      // A fall in the strobe cycle itself keeps the chip from taking that strobe
      if (reset_fall == 0) begin
        wait_frames_logged();
        tb_model_reset(number);
        tb_model_reset_release(first);
      end
      fork
        phase_reset(number, reset_fall, reset_rise, first);
      join_none
    end

    lock_fall = nd_stim_phase(number, 4);
    if (lock_fall >= 0) begin
      lock_rise = nd_stim_phase(number, 5);
      lock_fall_effect = longint'(nd_stim_phase(number, 6));
      lock_rise_effect = longint'(nd_stim_phase(number, 7));
      $display("tb: cmd_lock_i low from cycle %0d to %0d of crossing %0d", lock_fall, lock_rise,
               number);
      tb_model_lock_exact(number + longint'(lock_fall / CyclesPerCrossing), lock_fall_effect, 0);
      tb_model_lock_exact(number + longint'(lock_rise / CyclesPerCrossing), lock_rise_effect, 1);

      // The strobe of the first symbol taken comes late, which moves the grid
      late_cycles = nd_stim_phase(number, 8);
      if (late_cycles > 0) begin
        late_crossing = lock_rise_effect;
        $display("tb: crossing %0d lasts %0d cycles", late_crossing,
                 CyclesPerCrossing + late_cycles);
        tb_model_strobe_late(lock_rise_effect + 1, late_cycles);
      end
      lock_forced = 1'b1;
      fork
        phase_lock(lock_fall, lock_rise);
      join_none
    end
  endtask

  task automatic finish_run();
    int model_errors;
    longint checks;

    nd_stim_summary();
    $display("tb: %0d cycles, %0d crossings, %0d injections seen", cycle, crossing, injections);
    for (int lane = 0; lane < NumLanes; lane++)
      $display("tb: lane %0d took %0d frames, %0d data", lane, frames[lane], data_frames[lane]);
    if (nd_stim_value("token_upset") >= 0 && !upset_done) begin
      $error("the token upset of the scenario was never applied: the core held no token");
      errors++;
    end
    if (monitor_timing[0]) begin
      $display(
          "tb: HITS_STORED timed in %0d frames, %0d chosen in the cycle of a count and %0d in the cycle after",
          stored_frames, stored_frames_at_count, stored_frames_after_count);
      if (stored_frames_at_count == 0 || stored_frames_after_count == 0) begin
        $error("tb: no HITS_STORED frame was chosen in the cycle of a count or the cycle after");
        errors++;
      end
    end
    if (monitor_timing[2]) check_drop_windows();
    if (monitor_timing[1]) begin
      $display(
          "tb: READBACK_DROPPED timed in %0d frames against %0d dropped reads, %0d chosen %0d cycles after a strobe",
          dropped_frames, drop_strobes.size(), dropped_frames_at_bound, DisabledDropCycles + 1);
      $display(
          "tb: a dropped read was seen counted %0d cycles after its strobe at the earliest, and not yet counted %0d cycles after it at the latest",
          drop_earliest_seen, drop_latest_missing);
      if (drop_strobes.size() == 0 || dropped_frames_at_bound == 0) begin
        $error("tb: no READBACK_DROPPED frame was chosen at the bound after a dropped read");
        errors++;
      end
    end
`ifndef TB_STANDIN
    if (register_upsets_done != nd_stim_value("register_upsets")) begin
      $error("%0d of the %0d register upsets of the scenario were applied", register_upsets_done,
             nd_stim_value("register_upsets"));
      errors++;
    end
`endif
    model_errors = tb_model_finish();
    checks = tb_model_checks();
    tb_model_stats();
    if (model_errors == 0 && checks > 0 && errors == 0) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $error("TEST FAILED: %0d model errors, %0d checks, %0d testbench errors", model_errors,
             checks, errors);
    end
    $finish;
  endtask

  // Main sequence
  initial begin
    string scenario;
    string dump_path;
    int run_seed;
    longint number;

    started = 1'b0;
    upset_done = 1'b0;
    register_upsets_done = 0;
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd_symbol = '0;
    cmd_lock = 1'b1;
    lock_forced = 1'b0;
    late_crossing = -1;
    late_cycles = 0;
    disc = '0;
    want = '0;
    hold = '0;
    inject_seen = '0;
    crossing = 0;
    cycle = 0;
    crossing_cycle = 0;
    errors = 0;
    injections = 0;
    cycles_since_release = 0;
    last_data_cycle = 0;
    last_take_cycle = 0;

    frame_dump = 0;
    if ($value$plusargs("frame_dump=%s", dump_path)) frame_dump = $fopen(dump_path, "w");
    if (!$value$plusargs("scenario=%s", scenario)) $fatal(1, "tb: no +scenario=FILE given");
    if (!$value$plusargs("stim_seed=%d", run_seed)) run_seed = int'($urandom & 32'h7fff_ffff);
    $display("tb: %0dx%0d pixels, scenario %s, run seed %0d", Rows, Cols, scenario, run_seed);
    if (nd_stim_open(scenario, Rows, Cols, run_seed) != 0)
      $fatal(1, "tb: bad scenario %s", scenario);

    chip_id = ChipIdWidth'(nd_stim_value("chip_id"));
    pace_x100 = nd_stim_value("pace_x100");
    jitter_pct = nd_stim_value("jitter_pct");
    stall_permille = nd_stim_value("stall_permille");
    stall_max = nd_stim_value("stall_max");
    max_cycles = nd_stim_value("max_cycles");
    quiet = nd_stim_value("quiet");
    end_crossing = nd_stim_value("end_crossing");
    $display("tb: chip %0d, pace %0d.%02d cycles a frame, stall %0d per mille, end crossing %0d",
             chip_id, pace_x100 / 100, pace_x100 % 100, stall_permille, end_crossing);
    for (int lane = 0; lane < NumLanes; lane++) begin
      frames[lane] = 0;
      data_frames[lane] = 0;
      stall_left[lane] = 0;
      threshold[lane] = next_threshold();
      credit[lane] = threshold[lane];
    end
    tb_model_init(Rows, Cols, int'(chip_id));
    tb_model_lock(0, 1);
    check_trim = nd_stim_value("check_trim");
    monitor_timing = nd_stim_value("monitor_timing");
    strobe_cycle = -1;
    drops_known = 0;
    matrix_reads_known = 0;
    enable_writes_known = 0;
    drop_latest_missing = -1;
    drop_earliest_seen = longint'(TakeLimit);
    for (int lane = 0; lane < NumLanes; lane++) begin
      descrambler[lane]  = '1;
      choice_cycle[lane] = -1;
    end
    trim_checked = 'x;
    if (nd_stim_value("no_timeouts") != 0) tb_model_option("no_timeouts", 1);
    if (nd_stim_value("status_held_floor") > 0)
      tb_model_option("status_held_floor", nd_stim_value("status_held_floor"));
    if (nd_stim_value("overtake_floor") > 0)
      tb_model_option("overtake_floor", nd_stim_value("overtake_floor"));
    if (nd_stim_value("exact_counters") != 0) tb_model_option("exact_counters", 1);
    if (nd_stim_value("drop_balance") != 0) tb_model_option("drop_balance", 1);
    if (nd_stim_value("settled_drops") != 0) tb_model_option("settled_drops", 1);
    for (int counter = 0; counter < 21; counter++) begin
      string name;
      name = $sformatf("counter_floor_%0d", counter);
      if (nd_stim_value(name) > 0) tb_model_option(name, nd_stim_value(name));
    end

    // Power-up. In a two-state run from a random start, an asynchronous reset
    // that is low from time 0 never gives the flops an edge, so flops behind
    // idle clock gates would keep their random state. We let the reset
    // synchronizer fill with ones, then assert reset with a real falling
    // edge. Assertions are off while the state is still random.
    $assertoff;
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    #0.2 rst_n = 1'b0;
    @(posedge clk);
    $asserton;

    // Reset, then the first strobe in the first cycle after its release
    repeat (ResetCycles) @(posedge clk);
    started = 1'b1;
    rst_n <= 1'b1;
    repeat (ReleaseEdges) @(posedge clk);

    number = 0;
    while (number < longint'(end_crossing) || cycle - last_data_cycle < longint'(quiet)) begin
      run_crossing(number);
      number++;
    end
    finish_run();
  end

endmodule
