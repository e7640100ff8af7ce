// Reset test of the synthesized chip: from unknown flops, every control output
// must be known in reset and in every cycle after its release.

module tb_reset_known;
  import nd_pkg::*;

  localparam int unsigned Rows = `NETLIST_ROWS;
  localparam int unsigned Cols = `NETLIST_COLS;
  localparam int unsigned Pixels = Rows * Cols;
  localparam int unsigned ResetCycles = 8;
  // Four command symbols after the release
  localparam int unsigned CheckCycles = 4 * CyclesPerSymbol;

  logic clk;
  logic rst_n;
  logic [NumLanes-1:0][FrameWidth-1:0] lane_frame;
  logic [NumLanes-1:0] lane_valid;
  logic [TrimWidth*Pixels-1:0] trim;
  logic [Pixels-1:0] inject;
  int unsigned errors;
  int unsigned checks;

  nd_top #(
      .ROWS(Rows),
      .COLS(Cols)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .chip_id_i    (3'd2),
      .cmd_symbol_i ('0),
      .cmd_valid_i  (1'b0),
      .cmd_lock_i   (1'b1),
      .disc_i       ('0),
      .trim_o       (trim),
      .inject_o     (inject),
      .lane_frame_o (lane_frame),
      .lane_valid_o (lane_valid),
      .lane_ready_i ('1),
      .merge_frame_i('0),
      .merge_valid_i('0),
      .merge_lock_i ('0)
  );

  initial begin
    clk = 1'b0;
    forever #1.042 clk = !clk;
  end

  task automatic check(input logic condition, input string message);
    checks++;
    if (condition !== 1'b1) begin
      errors++;
      if (errors <= 20) $error("%s", message);
    end
  endtask

  task automatic check_outputs(input string when, input int unsigned cycle);
    check(!$isunknown(lane_valid), $sformatf(
          "%s, cycle %0d: lane_valid_o is %b", when, cycle, lane_valid));
    check(!$isunknown(inject), $sformatf("%s, cycle %0d: inject_o has X", when, cycle));
    check(!$isunknown(trim), $sformatf("%s, cycle %0d: trim_o has X", when, cycle));
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (lane_valid[lane] === 1'b1) begin
        check(!$isunknown(lane_frame[lane]), $sformatf(
              "%s, cycle %0d: lane %0d offers a frame with X", when, cycle, lane));
      end
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;

    // Reset from time 0, flops unknown
    rst_n  = 1'b0;
    @(negedge clk);
    for (int unsigned cycle = 1; cycle < ResetCycles; cycle++) begin
      @(negedge clk);
      check_outputs("in reset", cycle);
      check(lane_valid === '0, $sformatf(
            "in reset, cycle %0d: lane_valid_o is %b", cycle, lane_valid));
      check(inject === '0, $sformatf("in reset, cycle %0d: inject_o is not low", cycle));
    end

    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      check_outputs("after reset", cycle);
    end

    $display("%0d cycles after reset, %0d checks, %0d errors", CheckCycles, checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

endmodule
