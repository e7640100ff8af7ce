// Module testbench: a primary and three secondaries on one command line, the
// secondaries' lane 0 linked to the primary's inputs

`include "nd_assert.svh"

`ifndef TB_ROWS
`define TB_ROWS 16
`endif
`ifndef TB_COLS
`define TB_COLS 16
`endif

module tb_module;

  import nd_pkg::*;

  localparam int unsigned Rows = `TB_ROWS;
  localparam int unsigned Cols = `TB_COLS;
  localparam int unsigned Pixels = Rows * Cols;
  localparam int unsigned Chips = 4;
  localparam int unsigned Inputs = Chips - 1;
  localparam longint SymbolCrossings = longint'(CrossingsPerSymbol);
  localparam int unsigned ChangePhaseShift = 20;
  localparam int unsigned TakeLimit = 2000;
  localparam int unsigned Counters = 33;
  // Rising edges from rst_ni rising to the internal release
  localparam int unsigned ReleaseEdges = 17;
  // A chip's own reset is low from cycle 28 to 32 of the symbol period before
  // the symbol, so its release ends in the cycle before that symbol's strobe
  localparam int unsigned ResetFall = 28;
  localparam int unsigned ResetRise = CyclesPerSymbol - ReleaseEdges;
  localparam logic [BlockTypeWidth-1:0] BlockReadbackType = BlockReadback;

  if (Inputs != NumInputs) begin : g_inputs_mismatch
    $error("the module testbench links %0d inputs, the chip has %0d", Inputs, NumInputs);
  end

  // Scenario
  import "DPI-C" function int tb_module_open(
    input string path,
    input int    rows,
    input int    cols,
    input int    run_seed,
    input string run_dir
  );
  import "DPI-C" function int tb_chip_value(
    input int    chip,
    input string name
  );
  import "DPI-C" function int tb_chip_changes(
    input int     chip,
    input longint crossing
  );
  import "DPI-C" function int tb_chip_change(
    input int chip,
    input int index
  );
  import "DPI-C" function int tb_chip_cycle_changes(
    input int     chip,
    input longint crossing
  );
  import "DPI-C" function int tb_chip_cycle_change(
    input int chip,
    input int index
  );
  import "DPI-C" function void tb_chip_inject(
    input int     chip,
    input longint crossing,
    input int     pixel
  );
  import "DPI-C" function int tb_chip_reset(
    input int     chip,
    input longint crossing
  );
  import "DPI-C" function int tb_host_symbol(input longint crossing);
  import "DPI-C" function int tb_host_lock(input longint crossing);
  import "DPI-C" function int tb_host_hold(input longint crossing);
  import "DPI-C" function int tb_host_faults();
  import "DPI-C" function void tb_module_summary();
  import "DPI-C" function int tb_lane_delay(input int lane);
  import "DPI-C" function int tb_link_checked(input int link);
  import "DPI-C" function void tb_module_model_input_lock(
    input int     link,
    input longint crossing,
    input int     lock
  );
  import "DPI-C" function int tb_lane_block_type(
    input int              chip,
    input int              lane,
    input int              sync,
    input longint unsigned payload,
    input longint          cycle
  );
  import "DPI-C" function void tb_forwarding_report();
  import "DPI-C" function void tb_lane_restart(input int chip);

  // Reference model, one instance a chip
  import "DPI-C" function int tb_module_model_init(
    input int rows,
    input int cols,
    input int chip_ids
  );
  import "DPI-C" function void tb_chip_model_reset(
    input int     chip,
    input longint crossing
  );
  import "DPI-C" function void tb_chip_model_reset_release(
    input int     chip,
    input longint crossing
  );
  import "DPI-C" function void tb_module_model_lock(
    input longint crossing,
    input int     lock
  );
  import "DPI-C" function void tb_module_model_symbol(
    input longint crossing,
    input int     symbol
  );
  import "DPI-C" function void tb_chip_model_disc(
    input int     chip,
    input longint crossing,
    input int     pixel,
    input int     value
  );
  import "DPI-C" function int tb_chip_model_disc_phase(
    input int     chip,
    input longint crossing,
    input int     phase,
    input int     pixel,
    input int     value
  );
  import "DPI-C" function void tb_chip_model_inject_seen(
    input int     chip,
    input longint crossing,
    input int     pixel
  );
  import "DPI-C" function void tb_module_model_frame(
    input int              lane,
    input int              sync,
    input longint unsigned payload,
    input longint          crossing
  );
  import "DPI-C" function void tb_chip_model_lane_frame(
    input int              chip,
    input int              lane,
    input int              sync,
    input longint unsigned payload,
    input longint          crossing
  );
  import "DPI-C" function int tb_module_model_arrival(
    input int              lane,
    input int              sync,
    input longint unsigned payload,
    input longint          crossing
  );
  import "DPI-C" function void tb_chip_model_option(
    input int    chip,
    input string name,
    input int    value
  );
  import "DPI-C" function int tb_module_model_finish();
  import "DPI-C" function longint tb_module_model_checks();
  import "DPI-C" function void tb_module_model_stats();

  // Ports
  logic clk;
  logic [Chips-1:0] rst_n;
  logic [ChipIdWidth-1:0] chip_id[Chips];
  logic [SymbolWidth-1:0] cmd_symbol;
  logic cmd_valid;
  logic cmd_lock;
  logic [Pixels-1:0] disc[Chips];
  logic [TrimWidth*Pixels-1:0] trim[Chips];
  logic [Pixels-1:0] inject[Chips];
  logic [Pixels-1:0] inject_seen[Chips];
  logic [NumLanes-1:0][FrameWidth-1:0] lane_frame[Chips];
  logic [NumLanes-1:0] lane_valid[Chips];
  logic [NumLanes-1:0] lane_ready[Chips];
  logic [Inputs-1:0][FrameWidth-1:0] merge_frame;
  logic [Inputs-1:0] merge_valid;
  logic [Inputs-1:0] merge_lock;

  // Run state
  longint crossing;
  longint cycle;
  longint last_data_cycle;
  longint last_take_cycle;
  longint frames[Chips][NumLanes];
  longint data_frames[Chips][NumLanes];
  longint lane_readbacks[Chips][NumLanes];
  longint first_data_frame[NumLanes];
  longint last_data_frame[NumLanes];
  longint injections;
  int errors;
  int pace_x100[Chips];
  int jitter_pct[Chips];
  int stall_permille[Chips];
  int stall_max[Chips];
  int open_lanes[Chips];
  int lane_delay[NumLanes];
  // The primary's frames also go to the model in the order in which they reach
  // the receiver, when a lane reaches it later than the others
  bit arrivals;
  int max_cycles;
  int quiet;
  int end_crossing;
  bit started;
  int run_seed;
  logic [NumLanes-1:0] hold;
  int cycles_since_release[Chips];
  int frame_dump;

  typedef struct {
    longint due;
    int sync;
    longint unsigned payload;
  } lane_flight_t;
  lane_flight_t lane_flight[NumLanes][$];

  // Model options that a chip's section may set
  string options[] = '{
      "no_timeouts",
      "status_held_floor",
      "overtake_floor",
      "exact_counters",
      "drop_balance",
      "settled_drops"
  };

  // Clock, 480 MHz
  initial begin
    clk = 1'b0;
    forever #1.042 clk = !clk;
  end

  // Chips and links
  for (genvar chip = 0; chip < Chips; chip++) begin : g_chip
    nd_top #(
        .ROWS(Rows),
        .COLS(Cols)
    ) u_chip (
        .clk_i        (clk),
        .rst_ni       (rst_n[chip]),
        .chip_id_i    (chip_id[chip]),
        .cmd_symbol_i (cmd_symbol),
        .cmd_valid_i  (cmd_valid),
        .cmd_lock_i   (cmd_lock),
        .disc_i       (disc[chip]),
        .trim_o       (trim[chip]),
        .inject_o     (inject[chip]),
        .merge_frame_i(chip == 0 ? merge_frame : '0),
        .merge_valid_i(chip == 0 ? merge_valid : '0),
        .merge_lock_i (chip == 0 ? merge_lock : '0),
        .lane_frame_o (lane_frame[chip]),
        .lane_valid_o (lane_valid[chip]),
        .lane_ready_i (lane_ready[chip])
    );

    for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
      tb_module_serializer #(
          .Index(chip * NumLanes + lane)
      ) u_serializer (
          .clk           (clk),
          .started       (started),
          .run_seed      (run_seed),
          .pace_x100     (pace_x100[chip]),
          .jitter_pct    (jitter_pct[chip]),
          .stall_permille(stall_permille[chip]),
          .stall_max     (stall_max[chip]),
          .hold          (chip == 0 && hold[lane]),
          .lane_valid    (lane_valid[chip][lane]),
          .lane_ready    (lane_ready[chip][lane])
      );
      // A frame not taken stays offered and unchanged. This is checked at the
      // clock edge rather than as a concurrent assertion, which Verilator 5.052
      // failed in every cycle here while the values it reads stayed as required.
      logic [FrameWidth-1:0] held_frame;
      logic held;
      always @(posedge clk) begin
        if (started && held && rst_n[chip] &&
            (!lane_valid[chip][lane] || lane_frame[chip][lane] != held_frame)) begin
          $error("chip %0d lane %0d: a frame not taken was withdrawn or changed", chip, lane);
          errors++;
        end
        held_frame <= lane_frame[chip][lane];
        held <= rst_n[chip] && lane_valid[chip][lane] && !lane_ready[chip][lane];
      end
    end

    if (chip > 0) begin : g_link
      tb_module_link #(
          .Input(chip - 1)
      ) u_link (
          .clk        (clk),
          .started    (started),
          .crossing   (crossing),
          .lane_frame (lane_frame[chip][0]),
          .lane_valid (lane_valid[chip][0]),
          .lane_ready (lane_ready[chip][0]),
          .merge_frame(merge_frame[chip-1]),
          .merge_valid(merge_valid[chip-1]),
          .merge_lock (merge_lock[chip-1])
      );
    end

    `ND_ASSERT_KNOWN(inject_known, inject[chip], clk, rst_n[chip])
  end

  // Frames taken in the cycle that ends here
  task automatic take_frames();
    int sync;
    int block_type;
    longint unsigned payload;

    for (int chip = 0; chip < Chips; chip++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (!(lane_valid[chip][lane] && lane_ready[chip][lane])) continue;
        sync = int'(lane_frame[chip][lane][FrameWidth-1:PayloadWidth]);
        payload = lane_frame[chip][lane][PayloadWidth-1:0];
        frames[chip][lane]++;
        if (sync == int'(SyncData)) begin
          data_frames[chip][lane]++;
          last_data_cycle = cycle;
        end
        if (frame_dump != 0)
          $fdisplay(
              frame_dump, "%0d %0d %0d %0d %0d %h", crossing, cycle, chip, lane, sync, payload
          );

        // A readback answer must never leave on a lane that goes nowhere
        block_type = tb_lane_block_type(chip, lane, sync, payload, cycle);
        if (block_type == int'(BlockReadbackType)) begin
          lane_readbacks[chip][lane]++;
          if (open_lanes[chip][lane]) begin
            $error("chip %0d sent a readback frame on lane %0d, which is not connected", chip,
                   lane);
            errors++;
          end
        end

        if (chip == 0) begin
          last_take_cycle = cycle;
          if (sync == int'(SyncData)) begin
            if (first_data_frame[lane] < 0) first_data_frame[lane] = frames[0][lane];
            last_data_frame[lane] = frames[0][lane];
          end
          tb_module_model_frame(lane, sync, payload, crossing);
          if (arrivals)
            lane_flight[lane].push_back('{due: cycle + longint'(lane_delay[lane]), sync: sync,
                                        payload: payload});
        end else begin
          tb_chip_model_lane_frame(chip, lane, sync, payload, crossing);
        end
      end
    end

    // Frames reaching the receiver, a lane's own delay after their take
    deliver_arrivals(0);
  endtask

  // Frames due reach the receiver oldest first, and at the end of the run every
  // frame still on its way does
  task automatic deliver_arrivals(input bit all);
    int next;
    while (arrivals) begin
      next = -1;
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (lane_flight[lane].size() == 0 || (!all && lane_flight[lane][0].due > cycle)) continue;
        if (next < 0 || lane_flight[lane][0].due < lane_flight[next][0].due) next = lane;
      end
      if (next < 0) break;
      if (tb_module_model_arrival(
              next, lane_flight[next][0].sync, lane_flight[next][0].payload, crossing
          ) != 0) begin
        $error("tb: the model takes no lane arrivals, which lane delays need");
        errors++;
        arrivals = 1'b0;
      end
      void'(lane_flight[next].pop_front());
    end
  endtask

  always @(posedge clk) begin
    if (started) begin
      cycle <= cycle + 1;
      take_frames();

      // Analog injection, answered by the front end two crossings later
      for (int chip = 0; chip < Chips; chip++) begin
        if ((inject[chip] & ~inject_seen[chip]) != '0) begin
          for (int pixel = 0; pixel < Pixels; pixel++) begin
            if (inject[chip][pixel] && !inject_seen[chip][pixel]) begin
              tb_chip_model_inject_seen(chip, crossing, pixel);
              tb_chip_inject(chip, crossing, pixel);
              injections++;
            end
          end
        end
        inject_seen[chip] <= inject[chip];
      end

      // Reset behaviour at the lanes
      for (int chip = 0; chip < Chips; chip++) begin
        if (!rst_n[chip] || cycles_since_release[chip] < ReleaseEdges) begin
          if (lane_valid[chip] != '0) begin
            $error("chip %0d: lane_valid_o is %b in reset, %0d cycles after rst_ni rose", chip,
                   lane_valid[chip], cycles_since_release[chip]);
            errors++;
          end
        end else if (cycles_since_release[chip] == ReleaseEdges && lane_valid[chip] != '1) begin
          $error("chip %0d: lane_valid_o is %b in the first cycle after reset", chip,
                 lane_valid[chip]);
          errors++;
        end
        cycles_since_release[chip] <= rst_n[chip] ? cycles_since_release[chip] + 1 : 0;
        if (rst_n[chip] && $isunknown(lane_valid[chip])) begin
          $error("chip %0d: lane_valid_o is unknown: %b", chip, lane_valid[chip]);
          errors++;
        end
      end

      // Watchdog
      if (cycle > longint'(max_cycles)) begin
        $error("watchdog: %0d cycles run, the limit of the scenario", cycle);
        errors++;
        finish_run();
      end
      if (!rst_n[0] || &hold) last_take_cycle = cycle;
      if (cycle - last_take_cycle > longint'(TakeLimit) + longint'(pace_x100[0] / 2 +
                                                                    20 * stall_max[0])) begin
        $error("watchdog: no frame taken from the primary for %0d cycles", cycle - last_take_cycle);
        errors++;
        finish_run();
      end
    end
  end

  // A chip's own reset, beside the crossings of the others. The model hears of
  // it after the frames taken at the edge where rst_ni falls.
  task automatic chip_reset(input int chip, input longint number);
    repeat (ResetFall) @(posedge clk);
    #0.3 rst_n[chip] = 1'b0;
    tb_chip_model_reset(chip, number + longint'(ResetFall / CyclesPerCrossing));
    tb_chip_model_reset_release(chip, number + SymbolCrossings);
    tb_lane_restart(chip);
    $display("tb: chip %0d rst_ni low in crossing %0d, first symbol taken at %0d", chip,
             number + longint'(ResetFall / CyclesPerCrossing), number + SymbolCrossings);
    repeat (ResetRise - ResetFall) @(posedge clk);
    #0.3 rst_n[chip] = 1'b1;
  endtask

  // Command and front-end models, one crossing at a time
  task automatic run_crossing(input longint number);
    int symbol;
    int count;
    int change;
    int lock;
    logic [Pixels-1:0] disc_next;

    crossing <= number;
    hold <= NumLanes'(tb_host_hold(number));

    if (number % SymbolCrossings == 0) begin
      for (int chip = 0; chip < Chips; chip++) begin
        if (tb_chip_reset(chip, number + SymbolCrossings) != 0) begin
          automatic int reset_chip = chip;
          fork
            chip_reset(reset_chip, number);
          join_none
        end
      end

      symbol = tb_host_symbol(number);
      cmd_symbol <= SymbolWidth'(symbol);
      cmd_valid  <= 1'b1;
      tb_module_model_symbol(number, symbol);
    end

    // Discriminator changes at phase 0
    for (int chip = 0; chip < Chips; chip++) begin
      count = tb_chip_changes(chip, number);
      disc_next = disc[chip];
      for (int index = 0; index < count; index++) begin
        change = tb_chip_change(chip, index);
        disc_next[change/2] = change[0];
        tb_chip_model_disc(chip, number, change / 2, change % 2);
      end
      disc[chip] <= disc_next;
    end

    if (number % SymbolCrossings == 2) begin
      lock = tb_host_lock(number);
      if (lock != int'(cmd_lock)) begin
        $display("tb: lock %0d from crossing %0d", lock, number);
        cmd_lock <= lock[0];
        tb_module_model_lock(number, lock);
      end
    end

    @(posedge clk);
    cmd_valid <= 1'b0;
    drive_cycle_changes(number);
  endtask

  // Discriminator changes after phase 0, one write a chip and phase
  task automatic drive_cycle_changes(input longint number);
    int count[Chips];
    int index[Chips];
    int change;
    int pixel;
    int level;
    logic [Pixels-1:0] disc_next;

    for (int chip = 0; chip < Chips; chip++) begin
      count[chip] = tb_chip_cycle_changes(chip, number);
      index[chip] = 0;
    end
    for (int phase = 1; phase < CyclesPerCrossing; phase++) begin
      for (int chip = 0; chip < Chips; chip++) begin
        if (index[chip] < count[chip] && (tb_chip_cycle_change(
                chip, index[chip]
            ) >> ChangePhaseShift) == phase) begin
          disc_next = disc[chip];
          while (index[chip] < count[chip]) begin
            change = tb_chip_cycle_change(chip, index[chip]);
            if ((change >> ChangePhaseShift) != phase) break;
            pixel = (change & ((1 << ChangePhaseShift) - 1)) / 2;
            level = change % 2;
            disc_next[pixel] = level[0];
            if (tb_chip_model_disc_phase(chip, number, phase, pixel, level) != 0) begin
              $error("tb: the model has no per-cycle discriminator input");
              errors++;
            end
            index[chip]++;
          end
          disc[chip] <= disc_next;
        end
      end
      @(posedge clk);
    end
    for (int chip = 0; chip < Chips; chip++) begin
      if (index[chip] < count[chip]) begin
        $error("tb: chip %0d has %0d discriminator changes after the end of crossing %0d", chip,
               count[chip] - index[chip], number);
        errors++;
      end
    end
  endtask

  task automatic finish_run();
    int model_errors;
    longint checks;
    longint taken;

    tb_module_summary();
    $display("tb: %0d cycles, %0d crossings, %0d injections seen", cycle, crossing, injections);
    for (int chip = 0; chip < Chips; chip++)
      for (int lane = 0; lane < NumLanes; lane++)
        $display(
            "tb: chip %0d lane %0d took %0d frames, %0d data, %0d readback",
            chip,
            lane,
            frames[chip][lane],
            data_frames[chip][lane],
            lane_readbacks[chip][lane]
        );

    // Lane loads of the primary, data frames a frame taken from the lane's
    // first data frame to its last
    for (int lane = 0; lane < NumLanes; lane++) begin
      taken = first_data_frame[lane] < 0 ? 1 : last_data_frame[lane] - first_data_frame[lane] + 1;
      $display(
          "tb: primary lane %0d load %0.3f (%0d data frames of %0d from the first to the last)",
          lane, real'(data_frames[0][lane]) / real'(taken), data_frames[0][lane], taken);
    end

    tb_forwarding_report();

    deliver_arrivals(1);
    errors += tb_host_faults();
    model_errors = tb_module_model_finish();
    checks = tb_module_model_checks();
    tb_module_model_stats();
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
    string run_dir;
    string dump_path;
    int chip_ids;
    longint number;

    started = 1'b0;
    rst_n = '0;
    cmd_valid = 1'b0;
    cmd_symbol = '0;
    cmd_lock = 1'b1;
    hold = '0;
    crossing = 0;
    cycle = 0;
    errors = 0;
    injections = 0;
    last_data_cycle = 0;
    last_take_cycle = 0;
    chip_ids = 0;
    for (int chip = 0; chip < Chips; chip++) begin
      disc[chip] = '0;
      inject_seen[chip] = '0;
      cycles_since_release[chip] = 0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        frames[chip][lane] = 0;
        data_frames[chip][lane] = 0;
        lane_readbacks[chip][lane] = 0;
      end
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      first_data_frame[lane] = -1;
      last_data_frame[lane]  = -1;
    end

    frame_dump = 0;
    if ($value$plusargs("frame_dump=%s", dump_path)) frame_dump = $fopen(dump_path, "w");
    if (!$value$plusargs("scenario=%s", scenario)) $fatal(1, "tb: no +scenario=FILE given");
    if (!$value$plusargs("run_dir=%s", run_dir)) $fatal(1, "tb: no +run_dir=DIR given");
    if (!$value$plusargs("stim_seed=%d", run_seed)) run_seed = int'($urandom & 32'h7fff_ffff);
    $display("tb: four chips of %0dx%0d pixels, scenario %s, run seed %0d", Rows, Cols, scenario,
             run_seed);
    if (tb_module_open(scenario, Rows, Cols, run_seed, run_dir) != 0)
      $fatal(1, "tb: bad scenario %s", scenario);

    for (int chip = 0; chip < Chips; chip++) begin
      chip_id[chip] = ChipIdWidth'(tb_chip_value(chip, "chip_id"));
      for (int other = 0; other < chip; other++)
      if (chip_id[other] == chip_id[chip])
        $fatal(1, "tb: chips %0d and %0d share chip ID %0d", other, chip, chip_id[chip]);
      chip_ids |= int'(chip_id[chip]) << (8 * chip);
      pace_x100[chip] = tb_chip_value(chip, "pace_x100");
      jitter_pct[chip] = tb_chip_value(chip, "jitter_pct");
      stall_permille[chip] = tb_chip_value(chip, "stall_permille");
      stall_max[chip] = tb_chip_value(chip, "stall_max");
      open_lanes[chip] = tb_chip_value(chip, "open_lanes");
    end
    arrivals = 1'b0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_delay[lane] = tb_lane_delay(lane);
      if (lane_delay[lane] > 0) arrivals = 1'b1;
    end
    max_cycles = tb_chip_value(0, "max_cycles");
    quiet = tb_chip_value(0, "quiet");
    end_crossing = tb_chip_value(0, "end_crossing");
    $display("tb: primary pace %0d.%02d cycles a frame, stall %0d per mille, end crossing %0d",
             pace_x100[0] / 100, pace_x100[0] % 100, stall_permille[0], end_crossing);

    if (tb_module_model_init(Rows, Cols, chip_ids) != 0) begin
      $error("tb: the reference model has no instance for every chip");
      errors++;
    end
    tb_module_model_lock(0, 1);
    for (int link = 0; link < Inputs; link++) begin
      tb_module_model_input_lock(link, 0, 1);
      if (tb_link_checked(link) != 0)
        tb_chip_model_option(0, $sformatf("input_chip_%0d", link), link + 1);
    end
    if (tb_chip_value(0, "forward_all") > 0) tb_chip_model_option(0, "forward_all", 1);
    if (arrivals) tb_chip_model_option(0, "lane_arrivals", 1);
    for (int chip = 0; chip < Chips; chip++) begin
      foreach (options[index]) begin
        if (tb_chip_value(chip, options[index]) > 0)
          tb_chip_model_option(chip, options[index], tb_chip_value(chip, options[index]));
      end
      for (int counter = 0; counter < Counters; counter++) begin
        string name;
        name = $sformatf("counter_floor_%0d", counter);
        if (tb_chip_value(chip, name) > 0)
          tb_chip_model_option(chip, name, tb_chip_value(chip, name));
      end
    end

    // Power-up, as in the chip testbench: the reset synchronizers fill with
    // ones, then reset falls with a real edge
    $assertoff;
    rst_n = '1;
    repeat (3) @(posedge clk);
    #0.2 rst_n = '0;
    @(posedge clk);
    $asserton;

    // Reset, then the first strobe in the first cycle after its release
    repeat (4) @(posedge clk);
    started = 1'b1;
    rst_n <= '1;
    repeat (ReleaseEdges) @(posedge clk);

    number = 0;
    while (number < longint'(end_crossing) || cycle - last_data_cycle < longint'(quiet)) begin
      run_crossing(number);
      number++;
    end
    finish_run();
  end


endmodule
