// Upset test of the synthesized configuration block: every flop of every
// register copy is flipped in turn, and the voted value, the repair and the
// correction count are checked.

module tb_tmr_netlist;
  import nd_pkg::*;
  import nd_reg_pkg::*;

  localparam time ClockPeriod = 2ns;
  localparam int unsigned IncrementWidth = 18;
  localparam int unsigned WatchdogCycles = 200_000;
  localparam logic [ChipIdWidth-1:0] ChipId = 3'd5;
  localparam nd_reg_addr_t TmrCountLow = RegMonitorBase + nd_reg_addr_t'(2 * MonTmrCorrections);
  localparam nd_reg_addr_t TmrCountHigh = TmrCountLow + 1'b1;

  logic clk;
  logic rst_n;
  logic reg_write;
  logic reg_read;
  nd_reg_addr_t reg_addr;
  logic [RegDataWidth-1:0] reg_wdata;
  nd_config_t config_value;
  logic monitor_clear;
  logic readback_valid;
  nd_readback_t readback;
  logic readback_pop;
  logic tmr_corrected;
  logic [NumMonitorCounters-1:0][IncrementWidth-1:0] increments;
  logic [NumMonitorCounters-1:0][MonitorWidth-1:0] monitor_values;
  logic upset_value;
  int unsigned errors;
  int unsigned checks;

  `include "tmr_upsets.svh"

  // Synthesized block and the monitor counters in RTL
  nd_config u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .chip_id_i         (ChipId),
      .reg_write_i       (reg_write),
      .reg_read_i        (reg_read),
      .reg_addr_i        (reg_addr),
      .reg_wdata_i       (reg_wdata),
      .config_o          (config_value),
      .timing_write_o    (),
      .mask_reload_o     (),
      .monitor_clear_o   (monitor_clear),
      .op_valid_o        (),
      .op_o              (),
      .op_ready_i        (1'b1),
      .matrix_valid_i    (1'b0),
      .matrix_item_i     ('0),
      .matrix_column_i   ('0),
      .matrix_ready_o    (),
      .occupancy_i       ('0),
      .settling_i        (1'b0),
      .aligned_i         (1'b1),
      .active_lanes_i    (Lanes1),
      .monitor_i         (monitor_values),
      .input_lock_i      ('0),
      .input_forwarding_i('0),
      .forward_valid_i   ('0),
      .forward_entry_i   ('0),
      .forward_ready_o   (),
      .readback_valid_o  (readback_valid),
      .readback_o        (readback),
      .readback_origin_o (),
      .readback_pop_i    (readback_pop),
      .tmr_corrected_o   (tmr_corrected),
      .readback_dropped_o()
  );

  always_comb begin
    increments = '0;
    increments[MonTmrCorrections] = IncrementWidth'(tmr_corrected);
  end

  nd_monitor #(
      .IncrementWidth(IncrementWidth)
  ) u_monitor (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .clear_i    (monitor_clear),
      .increment_i(increments),
      .value_o    (monitor_values)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = !clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $error("watchdog: no end after %0d cycles", WatchdogCycles);
    $fatal(1, "TEST FAILED");
  end

  // Register model from the register map: field mask and reset value
  typedef struct {
    nd_reg_addr_t address;
    logic [RegDataWidth-1:0] mask;
    logic [RegDataWidth-1:0] reset;
  } register_t;

  register_t registers[$] = '{
      '{RegTrigLatency, 16'h03FF, 16'd500},
      '{RegTrigWindow, 16'h0003, 16'd0},
      '{RegTrigControl, 16'h0001, 16'd0},
      '{RegOutputMode, 16'h03FF, 16'h0060},
      '{RegStreamEvents, 16'h00FF, 16'd16},
      '{RegServiceRatio, 16'h00FF, 16'd50},
      '{RegBuildTimeout, 16'hFFFF, 16'd4095},
      '{RegResyncBound, 16'hFFFF, 16'd1024},
      '{RegColEnable0, 16'hFFFF, 16'hFFFF},
      '{RegColEnable1, 16'hFFFF, 16'hFFFF},
      '{RegColEnable2, 16'hFFFF, 16'hFFFF},
      '{RegColEnable3, 16'h0003, 16'h0003},
      '{RegCalControl, 16'h01FF, 16'h0001},
      '{RegInjectRowMask, 16'h00FF, 16'h00FF},
      '{RegInjectColMask, 16'h00FF, 16'h00FF},
      '{RegPixRow, 16'h01FF, 16'd0},
      '{RegPixPair, 16'h80FF, 16'd0},
      '{RegCoreSelect, 16'h0FFF, 16'd0}
  };
  logic [RegDataWidth-1:0] expected[nd_reg_addr_t];

  function automatic void check(input logic condition, input string message);
    checks++;
    if (condition !== 1'b1) begin
      errors++;
      $error("%s", message);
    end
  endfunction

  task automatic write_register(input nd_reg_addr_t address, input logic [RegDataWidth-1:0] data);
    @(negedge clk);
    reg_write = 1'b1;
    reg_addr  = address;
    reg_wdata = data;
    @(negedge clk);
    reg_write = 1'b0;
  endtask

  task automatic read_register(input nd_reg_addr_t address, output logic [RegDataWidth-1:0] data);
    @(negedge clk);
    reg_read = 1'b1;
    reg_addr = address;
    @(negedge clk);
    reg_read = 1'b0;
    while (readback_valid !== 1'b1) @(negedge clk);
    check(readback.source == SourceRegister && readback.address == ReadbackAddrWidth'(address),
          $sformatf(
          "readback of 0x%02h came back as source %0d address 0x%05h",
          address,
          readback.source,
          readback.address
          ));
    data = readback.data;
    readback_pop = 1'b1;
    @(negedge clk);
    readback_pop = 1'b0;
  endtask

  task automatic check_registers(input string when);
    logic [RegDataWidth-1:0] data;
    foreach (registers[index]) begin
      read_register(registers[index].address, data);
      check(data === expected[registers[index].address], $sformatf(
            "%s: register 0x%02h reads 0x%04h, expected 0x%04h",
            when,
            registers[index].address,
            data,
            expected[registers[index].address]
            ));
    end
  endtask

  // One upset: the flop takes the inverse of its bit at one edge, the vote
  // hides it, the next refresh repairs it and one correction is signalled.
  task automatic upset(input int unsigned index);
    nd_config_t voted;
    logic stored;
    @(negedge clk);
    voted = config_value;
    stored = flop_value(index);
    upset_value = !stored;
    force_flip(index);
    @(negedge clk);
    release_flip(index);
    check(flop_value(index) === !stored, $sformatf("%s did not take the upset", flop_name(index)));
    check(tmr_corrected === 1'b1, $sformatf("%s: no correction signalled", flop_name(index)));
    check(config_value === voted, $sformatf("%s: register value changed", flop_name(index)));
    @(negedge clk);
    check(flop_value(index) === stored, $sformatf("%s was not repaired", flop_name(index)));
    check(tmr_corrected === 1'b0, $sformatf("%s: correction still signalled", flop_name(index)));
    check(config_value === voted, $sformatf("%s: register value changed", flop_name(index)));
  endtask

  initial begin
    logic [RegDataWidth-1:0] low;
    logic [RegDataWidth-1:0] high;
    logic [RegDataWidth-1:0] data;
    int unsigned seed;

    errors = 0;
    checks = 0;
    reg_write = 1'b0;
    reg_read = 1'b0;
    reg_addr = '0;
    reg_wdata = '0;
    readback_pop = 1'b0;
    upset_value = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Reset from unknown flops
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    check(!$isunknown(config_value), "register values unknown after reset");
    check(tmr_corrected === 1'b0, "correction signalled after reset");
    foreach (registers[index]) expected[registers[index].address] = registers[index].reset;
    check_registers("after reset");

    // Random contents
    foreach (registers[index]) begin
      data = RegDataWidth'($urandom) & registers[index].mask;
      if (registers[index].address == RegTrigLatency)
        data = RegDataWidth'($urandom_range(16, 1000));
      write_register(registers[index].address, data);
      expected[registers[index].address] = data;
    end
    check_registers("after writes");

    // Every flop of every copy, one at a time
    for (int unsigned index = 0; index < NumUpsetFlops; index++) begin
      upset(index);
    end
    check_registers("after upsets");

    read_register(TmrCountLow, low);
    read_register(TmrCountHigh, high);
    check({high, low} == 32'(NumUpsetFlops), $sformatf(
          "TMR_CORRECTIONS reads %0d after %0d upsets", {high, low}, NumUpsetFlops));

    $display("%0d flops upset, %0d checks, %0d errors", NumUpsetFlops, checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

endmodule
