// Direct test of the RAM macro models, for the modes the wrappers leave unused

module tb_ram_models;

  localparam int unsigned RegfileWidth = 20;
  localparam int unsigned RegfileDepth = 16;
  localparam int unsigned RegfileAddressWidth = $clog2(RegfileDepth);
  localparam int unsigned SramWidth = 12;
  localparam int unsigned SramDepth = 8;
  localparam int unsigned SramAddressWidth = $clog2(SramDepth);
  localparam int unsigned Ticks = 30000;

  typedef logic [RegfileWidth-1:0] regfile_word_t;
  typedef logic [SramWidth-1:0] sram_word_t;

  // Register file, with its own read and write clocks
  logic rclk;
  logic wclk;
  logic ren;
  logic [RegfileAddressWidth-1:0] raddr;
  regfile_word_t rdata;
  logic wen;
  logic [RegfileAddressWidth-1:0] waddr;
  regfile_word_t wdata;
  regfile_word_t wmask;

  nd_model_regfile #(
      .WIDTH(RegfileWidth),
      .DEPTH(RegfileDepth)
  ) u_regfile (
      .rclk     (rclk),
      .ren_in   (ren),
      .raddr_in (raddr),
      .rdata_out(rdata),
      .wclk     (wclk),
      .wen_in   (wen),
      .waddr_in (waddr),
      .wdata_in (wdata),
      .wmask_in (wmask)
  );

  // Single-port RAM
  logic clk;
  logic ce;
  logic we;
  logic [SramAddressWidth-1:0] addr;
  sram_word_t wd;
  sram_word_t rd;

  nd_model_sram #(
      .WIDTH(SramWidth),
      .DEPTH(SramDepth)
  ) u_sram (
      .clk    (clk),
      .ce_in  (ce),
      .we_in  (we),
      .addr_in(addr),
      .wd_in  (wd),
      .rd_out (rd)
  );

  regfile_word_t regfile_reference[RegfileDepth];
  sram_word_t sram_reference[SramDepth];
  int unsigned errors;
  int unsigned checks;

  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 10) $error("%s", message);
    end
  endfunction

  // One tick raises the chosen clocks together and checks the outputs after
  task automatic tick(input bit read_edge, input bit write_edge, input bit sram_edge);
    #0.5;
    rclk = read_edge;
    wclk = write_edge;
    clk  = sram_edge;
    #0.25;
    rclk = 1'b0;
    wclk = 1'b0;
    clk  = 1'b0;
    #0.25;
  endtask

  task automatic regfile_idle();
    ren   = 1'b0;
    wen   = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    wmask = '0;
  endtask

  task automatic sram_idle();
    ce   = 1'b0;
    we   = 1'b0;
    addr = '0;
    wd   = '0;
  endtask

  // Full words everywhere, so every later read has a known answer
  task automatic preload();
    for (int unsigned entry = 0; entry < RegfileDepth; entry++) begin
      regfile_idle();
      wen = 1'b1;
      waddr = RegfileAddressWidth'(entry);
      wdata = RegfileWidth'($urandom);
      wmask = '1;
      regfile_reference[entry] = wdata;
      tick(1'b0, 1'b1, 1'b0);
    end
    for (int unsigned entry = 0; entry < SramDepth; entry++) begin
      sram_idle();
      ce = 1'b1;
      we = 1'b1;
      addr = SramAddressWidth'(entry);
      wd = SramWidth'($urandom);
      sram_reference[entry] = wd;
      tick(1'b0, 1'b0, 1'b1);
    end
    regfile_idle();
    sram_idle();
  endtask

  // Random traffic
  // The read clock rises on every third tick and the write clock on every
  // second, so a read meets a write of its address on the same edge now and
  // then, and returns the word before that write.
  task automatic traffic();
    regfile_word_t expected;
    int unsigned reads;
    int unsigned partial_writes;
    int unsigned same_edge_reads;
    bit read_edge;
    bit write_edge;
    int mask_kind;

    expected = rdata;
    reads = 0;
    partial_writes = 0;
    same_edge_reads = 0;
    for (int unsigned index = 0; index < Ticks; index++) begin
      read_edge = (index % 3 == 0);
      write_edge = (index % 2 == 0);
      ren = ($urandom_range(3) != 0);
      wen = ($urandom_range(2) != 0);
      waddr = RegfileAddressWidth'($urandom_range(RegfileDepth - 1));
      raddr = ($urandom_range(3) == 0) ? waddr :
          RegfileAddressWidth'($urandom_range(RegfileDepth - 1));
      wdata = RegfileWidth'($urandom);
      mask_kind = int'($urandom_range(3));
      case (mask_kind)
        0: wmask = '1;
        1: wmask = '0;
        default: wmask = RegfileWidth'($urandom);
      endcase

      if (read_edge && ren) begin
        expected = regfile_reference[raddr];
        reads++;
        if (write_edge && wen && raddr == waddr) same_edge_reads++;
      end
      if (write_edge && wen) begin
        regfile_reference[waddr] = (regfile_reference[waddr] & ~wmask) | (wdata & wmask);
        if (wmask != '0 && wmask != '1) partial_writes++;
      end

      tick(read_edge, write_edge, 1'b0);
      check(rdata === expected, $sformatf(
            "tick %0d: register file read %h, expected %h", index, rdata, expected));
    end
    regfile_idle();
    check(reads > Ticks / 8 && partial_writes > Ticks / 8 && same_edge_reads > 10, $sformatf(
          "thin traffic: %0d reads, %0d partial writes, %0d on one edge",
          reads,
          partial_writes,
          same_edge_reads
          ));
  endtask

  // Unknown controls
  // An unknown enable, or an unknown address or write enable while enabled,
  // must spoil the whole array of the port it reaches. An unknown address of
  // a port that is not enabled must change nothing.
  task automatic regfile_all_unknown(input string where);
    for (int unsigned entry = 0; entry < RegfileDepth; entry++) begin
      regfile_idle();
      ren   = 1'b1;
      raddr = RegfileAddressWidth'(entry);
      tick(1'b1, 1'b0, 1'b0);
      check(rdata === 'x, $sformatf("%s: entry %0d reads %h, not all X", where, entry, rdata));
    end
    regfile_idle();
  endtask

  task automatic regfile_all_known(input string where);
    for (int unsigned entry = 0; entry < RegfileDepth; entry++) begin
      regfile_idle();
      ren   = 1'b1;
      raddr = RegfileAddressWidth'(entry);
      tick(1'b1, 1'b0, 1'b0);
      check(rdata === regfile_reference[entry], $sformatf(
            "%s: entry %0d reads %h, expected %h", where, entry, rdata, regfile_reference[entry]));
    end
    regfile_idle();
  endtask

  task automatic sram_all_unknown(input string where);
    for (int unsigned entry = 0; entry < SramDepth; entry++) begin
      sram_idle();
      ce   = 1'b1;
      addr = SramAddressWidth'(entry);
      tick(1'b0, 1'b0, 1'b1);
      check(rd === 'x, $sformatf("%s: entry %0d reads %h, not all X", where, entry, rd));
    end
    sram_idle();
  endtask

  task automatic sram_all_known(input string where);
    for (int unsigned entry = 0; entry < SramDepth; entry++) begin
      sram_idle();
      ce   = 1'b1;
      addr = SramAddressWidth'(entry);
      tick(1'b0, 1'b0, 1'b1);
      check(rd === sram_reference[entry], $sformatf(
            "%s: entry %0d reads %h, expected %h", where, entry, rd, sram_reference[entry]));
    end
    sram_idle();
  endtask

  task automatic unknown_controls();
    regfile_word_t held;
    sram_word_t sram_held;

    // Register file read port
    preload();
    ren = 1'b1;
    raddr = 'x;
    raddr[0] = 1'b0;
    tick(1'b1, 1'b0, 1'b0);
    check(rdata === 'x, $sformatf("read of an unknown address gave %h", rdata));
    regfile_all_known("after a read of an unknown address");

    ren = 1'bx;
    tick(1'b1, 1'b0, 1'b0);
    check(rdata === 'x, $sformatf("read with an unknown enable gave %h", rdata));
    regfile_all_known("after a read with an unknown enable");

    held  = rdata;
    raddr = 'x;
    tick(1'b1, 1'b0, 1'b0);
    check(rdata === held, $sformatf(
          "idle read port with an unknown address gave %h, held %h", rdata, held));

    // Register file write port
    waddr = 'x;
    wdata = 'x;
    wmask = 'x;
    tick(1'b0, 1'b1, 1'b0);
    regfile_all_known("after an idle write port with unknown inputs");

    wen = 1'b1;
    waddr = 'x;
    waddr[RegfileAddressWidth-1] = 1'b1;
    wdata = '1;
    wmask = '1;
    tick(1'b0, 1'b1, 1'b0);
    regfile_all_unknown("after a write to an unknown address");

    preload();
    regfile_all_known("after the second preload");
    wen   = 1'bx;
    waddr = '0;
    wmask = '0;
    tick(1'b0, 1'b1, 1'b0);
    regfile_all_unknown("after a write with an unknown enable");

    // Single-port RAM
    preload();
    ce   = 1'b1;
    addr = SramAddressWidth'(1);
    tick(1'b0, 1'b0, 1'b1);
    sram_held = rd;
    ce = 1'b0;
    we = 1'bx;
    addr = 'x;
    wd = 'x;
    tick(1'b0, 1'b0, 1'b1);
    check(rd === sram_held, $sformatf("idle RAM with unknown inputs gave %h, not %h", rd, sram_held
          ));
    sram_all_known("after an idle RAM with unknown inputs");

    ce   = 1'b1;
    we   = 1'b0;
    addr = 'x;
    tick(1'b0, 1'b0, 1'b1);
    check(rd === 'x, $sformatf("RAM read of an unknown address gave %h", rd));
    sram_all_unknown("after a RAM access to an unknown address");

    preload();
    ce   = 1'b1;
    we   = 1'bx;
    addr = SramAddressWidth'(2);
    tick(1'b0, 1'b0, 1'b1);
    check(rd === 'x, $sformatf("RAM access with an unknown write enable gave %h", rd));
    sram_all_unknown("after a RAM access with an unknown write enable");

    preload();
    ce = 1'bx;
    tick(1'b0, 1'b0, 1'b1);
    check(rd === 'x, $sformatf("RAM access with an unknown enable gave %h", rd));
    sram_all_unknown("after a RAM access with an unknown enable");
  endtask

  initial begin
    logic probe;
    bit   unknown_checks;

    errors = 0;
    checks = 0;
    rclk = 1'b0;
    wclk = 1'b0;
    clk = 1'b0;
    regfile_idle();
    sram_idle();
    unknown_checks = $test$plusargs("unknown_controls");

    if (unknown_checks) begin
      // A two-state simulator turns the X below into 0 or 1, so these checks
      // cannot run there and the test fails instead of passing without them
      probe = 1'bx;
      if (probe !== 1'bx) $fatal(1, "unknown_controls needs a four-state simulator");
      unknown_controls();
    end else begin
      preload();
      regfile_all_known("after preload");
      sram_all_known("after preload");
      traffic();
    end

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED, %0d errors", errors);
    $finish;
  end

endmodule
