// Self-checking test of nd_cmd_decoder against a symbol-level model of the command rules

module tb_cmd_decoder;

  import nd_pkg::*;

  // The decoder answers two cycles after the strobe at its input
  localparam int unsigned OutputDelay = 2;
  localparam int unsigned RandomSymbols = 20000;
  localparam int unsigned WatchdogCycles = 2000000;
  localparam logic [2:0] ChipId = 3'd5;

  logic clk;
  logic rst_n;
  logic [15:0] symbol;
  logic valid;
  logic lock;
  int unsigned errors;
  int unsigned checks;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1.0 clk = !clk;
  end

  // Design under test
  logic symbol_stb;
  logic trig_valid;
  logic [3:0] trig_pattern;
  logic [4:0] trig_tag;
  logic bcr;
  logic ecr;
  logic reg_write;
  logic [6:0] reg_addr;
  logic [15:0] reg_wdata;
  logic reg_read;
  logic cal;
  logic cal_digital;
  logic [8:0] cal_delay;
  logic err_bad_check;
  logic err_broken;
  logic err_unexpected;
  logic err_lock_loss;

  nd_cmd_decoder u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .symbol_i        (symbol),
      .valid_i         (valid),
      .lock_i          (lock),
      .chip_id_i       (ChipId),
      .symbol_stb_o    (symbol_stb),
      .trig_valid_o    (trig_valid),
      .trig_pattern_o  (trig_pattern),
      .trig_tag_o      (trig_tag),
      .bcr_o           (bcr),
      .ecr_o           (ecr),
      .reg_write_o     (reg_write),
      .reg_addr_o      (reg_addr),
      .reg_wdata_o     (reg_wdata),
      .reg_read_o      (reg_read),
      .cal_o           (cal),
      .cal_digital_o   (cal_digital),
      .cal_delay_o     (cal_delay),
      .err_bad_check_o (err_bad_check),
      .err_broken_o    (err_broken),
      .err_unexpected_o(err_unexpected),
      .err_lock_loss_o (err_lock_loss)
  );

  // Expected outputs of one cycle
  typedef struct packed {
    logic stb;
    logic trig;
    logic [3:0] pattern;
    logic [4:0] tag;
    logic bcr;
    logic ecr;
    logic write;
    logic read;
    logic [6:0] addr;
    logic [15:0] wdata;
    logic cal;
    logic digital;
    logic [8:0] delay;
    logic bad;
    logic broken;
    logic unexpected;
    logic lock_loss;
  } outputs_t;

  // CRC-4 as polynomial division, independent of the package function
  function automatic logic [3:0] reference_check(input logic [11:0] message);
    logic [15:0] remainder;
    remainder = {message, 4'b0000};
    for (int i = 15; i >= 4; i--) begin
      if (remainder[i]) begin
        remainder = remainder ^ (16'b1_0011 << (i - 4));
      end
    end
    return remainder[3:0];
  endfunction

  function automatic logic [15:0] make_symbol(input logic [2:0] code, input logic [8:0] data);
    return {code, data, reference_check({code, data})};
  endfunction

  // Reference model of the command rules
  typedef enum int {
    ModelIdle,
    ModelWrite,
    ModelRead,
    ModelCal
  } model_command_e;

  model_command_e model_command;
  int unsigned model_data_seen;
  logic model_match;
  logic model_digital;
  logic [4:0] model_addr_high;
  logic [1:0] model_addr_low;
  logic [6:0] model_wdata_high;
  logic [1:0] lock_history;
  logic lock_sync_prev;
  outputs_t expected[OutputDelay+1];

  // Event counts
  int unsigned seen_trig;
  int unsigned seen_bcr;
  int unsigned seen_ecr;
  int unsigned seen_write;
  int unsigned seen_read;
  int unsigned seen_cal;
  int unsigned seen_bad;
  int unsigned seen_broken;
  int unsigned seen_unexpected;
  int unsigned seen_lock_loss;
  int unsigned seen_foreign;
  int unsigned seen_first_cycle;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  task automatic model_reset();
    model_command = ModelIdle;
    model_data_seen = 0;
    model_match = 1'b0;
    model_digital = 1'b0;
    model_addr_high = '0;
    model_addr_low = '0;
    model_wdata_high = '0;
    lock_history = 2'b11;
    lock_sync_prev = 1'b1;
    for (int i = 0; i <= OutputDelay; i++) begin
      expected[i] = '0;
    end
  endtask

  function automatic outputs_t model_symbol(input logic [15:0] value);
    outputs_t out;
    logic [2:0] code;
    logic [8:0] data;
    logic starts;
    out = '0;
    out.stb = 1'b1;
    code = value[15:13];
    data = value[12:4];
    starts = (code == 3'd5) || (code == 3'd6) || (code == 3'd7);
    if (value[3:0] != reference_check(value[15:4])) begin
      out.bad = 1'b1;
      out.broken = (model_command != ModelIdle);
      model_command = ModelIdle;
    end else if (code == 3'd0) begin
      case (model_command)
        ModelIdle: out.unexpected = 1'b1;
        ModelWrite: begin
          if (model_data_seen == 0) begin
            model_addr_low   = data[8:7];
            model_wdata_high = data[6:0];
            model_data_seen  = 1;
          end else begin
            out.write = model_match;
            if (model_match) begin
              out.addr  = {model_addr_high, model_addr_low};
              out.wdata = {model_wdata_high, data};
            end
            if (!model_match) seen_foreign++;
            model_command = ModelIdle;
          end
        end
        ModelRead: begin
          out.read = model_match;
          if (model_match) out.addr = {model_addr_high, data[8:7]};
          if (!model_match) seen_foreign++;
          model_command = ModelIdle;
        end
        default: begin
          out.cal = model_match;
          if (model_match) begin
            out.digital = model_digital;
            out.delay   = data;
          end
          if (!model_match) seen_foreign++;
          model_command = ModelIdle;
        end
      endcase
    end else if (code == 3'd1) begin
      out.trig = 1'b1;
      out.pattern = data[8:5];
      out.tag = data[4:0];
    end else if (code == 3'd2) begin
      out.bcr = 1'b1;
    end else if (code == 3'd3) begin
      out.ecr = 1'b1;
    end else if (starts) begin
      out.broken = (model_command != ModelIdle);
      model_command = (code == 3'd5) ? ModelWrite : (code == 3'd6) ? ModelRead : ModelCal;
      model_data_seen = 0;
      model_match = (data[8:6] == ChipId) || data[5];
      model_addr_high = data[4:0];
      model_digital = data[4];
    end
    return out;
  endfunction

  // Compare and advance the model at every edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      outputs_t seen;
      outputs_t now;
      logic lock_sync;
      cycle++;

      // Outputs of this cycle
      seen = '0;
      seen.stb = symbol_stb;
      seen.trig = trig_valid;
      seen.bcr = bcr;
      seen.ecr = ecr;
      seen.write = reg_write;
      seen.read = reg_read;
      seen.cal = cal;
      seen.bad = err_bad_check;
      seen.broken = err_broken;
      seen.unexpected = err_unexpected;
      seen.lock_loss = err_lock_loss;
      if (trig_valid) begin
        seen.pattern = trig_pattern;
        seen.tag = trig_tag;
      end
      if (reg_write || reg_read) seen.addr = reg_addr;
      if (reg_write) seen.wdata = reg_wdata;
      if (cal) begin
        seen.digital = cal_digital;
        seen.delay   = cal_delay;
      end

      // The strobe output comes one cycle ahead of the command outputs
      now = expected[OutputDelay-1];
      now.stb = expected[OutputDelay-2].stb;
      checks++;
      if (seen !== now) begin
        fail($sformatf("outputs %p, expected %p", seen, now));
      end

      // Count what was checked
      if (now.trig) seen_trig++;
      if (now.bcr) seen_bcr++;
      if (now.ecr) seen_ecr++;
      if (now.write) seen_write++;
      if (now.read) seen_read++;
      if (now.cal) seen_cal++;
      if (now.bad) seen_bad++;
      if (now.broken) seen_broken++;
      if (now.unexpected) seen_unexpected++;
      if (now.lock_loss) seen_lock_loss++;

      for (int i = OutputDelay; i > 0; i--) begin
        expected[i] = expected[i-1];
      end

      // Inputs of this cycle
      lock_sync   = lock_history[1];
      expected[0] = '0;
      if (lock_sync_prev && !lock_sync) begin
        expected[0].lock_loss = 1'b1;
        expected[0].broken = (model_command != ModelIdle);
        model_command = ModelIdle;
      end else if (valid && lock_sync) begin
        expected[0] = model_symbol(symbol);
      end
      lock_sync_prev = lock_sync;
      lock_history   = {lock_history[0], lock};
    end
  end

  // Stimulus
  task automatic send(input logic [15:0] value, input int unsigned gap);
    symbol = value;
    valid  = 1'b1;
    @(negedge clk);
    valid  = 1'b0;
    symbol = 16'(($urandom));
    repeat (gap) @(negedge clk);
  endtask

  function automatic logic [8:0] head_data(input logic [2:0] chip, input logic broadcast,
                                           input logic [4:0] low);
    return {chip, broadcast, low};
  endfunction

  function automatic logic [15:0] random_symbol();
    int unsigned pick;
    logic [2:0] code;
    logic [8:0] data;
    pick = $urandom_range(99);
    data = 9'($urandom);
    if (pick < 35) code = 3'd0;
    else if (pick < 55) code = 3'd1;
    else if (pick < 60) code = 3'd2;
    else if (pick < 65) code = 3'd3;
    else if (pick < 70) code = 3'd4;
    else code = 3'($urandom_range(7, 5));
    // Mostly this chip or broadcast
    if (code >= 3'd5 && $urandom_range(99) < 70) begin
      data[8:6] = ChipId;
    end
    return make_symbol(code, data);
  endfunction

  task automatic directed();
    logic [15:0] value;

    // Every single symbol
    for (int unsigned pattern = 0; pattern < 16; pattern++) begin
      send(make_symbol(3'd1, {4'(pattern), 5'($urandom)}), 47);
    end
    send(make_symbol(3'd2, 9'h1FF), 47);
    send(make_symbol(3'd3, 9'h000), 47);
    send(make_symbol(3'd4, 9'h0AA), 47);

    // WRITE, READ and CAL for this chip, by broadcast and for another chip
    send(make_symbol(3'd5, head_data(ChipId, 1'b0, 5'h15)), 47);
    send(make_symbol(3'd0, 9'b10_1010101), 47);
    send(make_symbol(3'd0, 9'h1C3), 47);
    send(make_symbol(3'd6, head_data(3'd2, 1'b1, 5'h0F)), 47);
    send(make_symbol(3'd0, 9'b11_0000000), 47);
    send(make_symbol(3'd7, {ChipId, 1'b0, 1'b1, 4'b0000}), 47);
    send(make_symbol(3'd0, 9'd300), 47);
    send(make_symbol(3'd5, head_data(3'd1, 1'b0, 5'h02)), 47);
    send(make_symbol(3'd0, 9'h055), 47);
    send(make_symbol(3'd0, 9'h0AA), 47);

    // Single symbols inside multi-symbol commands
    send(make_symbol(3'd5, head_data(ChipId, 1'b0, 5'h03)), 47);
    send(make_symbol(3'd1, 9'h1E7), 47);
    send(make_symbol(3'd0, 9'h123), 47);
    send(make_symbol(3'd2, 9'h000), 47);
    send(make_symbol(3'd3, 9'h000), 47);
    send(make_symbol(3'd4, 9'h000), 47);
    send(make_symbol(3'd0, 9'h0F0), 47);

    // Bad check field inside a command, and alone
    send(make_symbol(3'd7, {3'd0, 1'b1, 1'b0, 4'b0000}), 47);
    value = make_symbol(3'd0, 9'd17);
    send(value ^ 16'h0001, 47);
    send(make_symbol(3'd0, 9'd17), 47);
    send(make_symbol(3'd1, 9'h1FF) ^ 16'h8000, 47);

    // A new command breaks the one in progress
    send(make_symbol(3'd6, head_data(ChipId, 1'b0, 5'h01)), 47);
    send(make_symbol(3'd5, head_data(ChipId, 1'b0, 5'h02)), 47);
    send(make_symbol(3'd0, 9'h000), 47);
    send(make_symbol(3'd7, head_data(ChipId, 1'b0, 5'h00)), 47);
    send(make_symbol(3'd0, 9'd1), 47);

    // Lock loss in mid-command, symbols while unlocked, then a new command
    send(make_symbol(3'd5, head_data(ChipId, 1'b0, 5'h07)), 10);
    lock = 1'b0;
    repeat (5) @(negedge clk);
    send(make_symbol(3'd0, 9'h001), 20);
    lock = 1'b1;
    repeat (3) @(negedge clk);
    send(make_symbol(3'd0, 9'h002), 47);
    send(make_symbol(3'd6, head_data(ChipId, 1'b1, 5'h1F)), 47);
    send(make_symbol(3'd0, 9'h080), 47);
  endtask

  task automatic random_traffic(input int unsigned count);
    for (int unsigned n = 0; n < count; n++) begin
      logic [15:0] value;
      value = random_symbol();
      if ($urandom_range(99) < 4) begin
        value = value ^ (16'h0001 << $urandom_range(15));
      end
      if ($urandom_range(999) < 5) begin
        lock = 1'b0;
      end else if (!lock && $urandom_range(99) < 20) begin
        lock = 1'b1;
      end
      send(value, ($urandom_range(3) == 0) ? 47 : $urandom_range(5));
    end
  endtask

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $error("watchdog: test did not finish in %0d cycles", WatchdogCycles);
    $display("TEST FAILED: watchdog");
    $finish;
  end

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    seen_trig = 0;
    seen_bcr = 0;
    seen_ecr = 0;
    seen_write = 0;
    seen_read = 0;
    seen_cal = 0;
    seen_bad = 0;
    seen_broken = 0;
    seen_unexpected = 0;
    seen_lock_loss = 0;
    seen_foreign = 0;
    seen_first_cycle = 0;
    rst_n = 1'b0;
    valid = 1'b0;
    lock = 1'b1;
    symbol = '0;
    repeat (3) @(negedge clk);

    // A symbol in the first cycle after reset
    rst_n = 1'b1;
    send(make_symbol(3'd1, 9'h1A5), 47);
    directed();

    // Reset in mid-command, then again a symbol in the first cycle
    send(make_symbol(3'd5, head_data(ChipId, 1'b0, 5'h09)), 5);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    send(make_symbol(3'd0, 9'h000), 47);
    send(make_symbol(3'd2, 9'h000), 47);

    random_traffic(RandomSymbols);
    lock = 1'b1;
    repeat (10) @(negedge clk);

    $display("checked %0d cycles: %0d triggers, %0d BCR, %0d ECR, %0d writes, %0d reads, %0d CAL",
             checks, seen_trig, seen_bcr, seen_ecr, seen_write, seen_read, seen_cal);
    $display(
        "errors: %0d bad check, %0d broken, %0d unexpected, %0d lock loss, %0d for other chips",
        seen_bad, seen_broken, seen_unexpected, seen_lock_loss, seen_foreign);
    if (seen_trig == 0 || seen_bcr == 0 || seen_ecr == 0 || seen_write == 0 || seen_read == 0 ||
        seen_cal == 0 || seen_bad == 0 || seen_broken == 0 || seen_unexpected == 0 ||
        seen_lock_loss == 0 || seen_foreign == 0) begin
      fail("some event kind was never checked");
    end
    if (errors == 0 && checks != 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
