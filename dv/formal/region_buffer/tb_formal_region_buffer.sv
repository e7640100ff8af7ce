// Random-stimulus run of the nd_region_buffer proof harness, so its properties are also checked in simulation

module tb_formal_region_buffer;

  import nd_pkg::*;

  localparam int unsigned Cycles = 100000;

  logic                                                   clk;
  logic                                                   rst_n;
  nd_bcast_t                                              bcast;
  logic                                                   enable;
  logic             [RegionPixels-1:0]                    disc;
  logic             [RegionPixels-1:0]                    force_hit;
  logic                                                   force_cycle;
  logic             [   FineWidth-1:0]                    window_cycle;
  logic                                                   window_valid;
  logic             [RegionPixels-1:0]                    cfg_write;
  nd_pixel_config_t [  RegionSize-1:0]                    cfg_data;
  logic             [ RegionSlots-1:0][TagCountWidth-1:0] slot_advance;
  logic                                                   drop_matched;
  logic                                                   resync;

  formal_region_buffer harness (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .bcast_i       (bcast),
      .enable_i      (enable),
      .disc_i        (disc),
      .force_i       (force_hit),
      .force_cycle_i (force_cycle),
      .window_cycle_i(window_cycle),
      .window_valid_i(window_valid),
      .cfg_write_i   (cfg_write),
      .cfg_data_i    (cfg_data),
      .slot_advance_i(slot_advance),
      .drop_matched_i(drop_matched),
      .resync_i      (resync)
  );

  initial begin
    clk = 1'b0;
    forever #1.0 clk = !clk;
  end

  // Transitions reached
  int unsigned allocations;
  int unsigned decisions;
  int unsigned advances;
  int unsigned fine_values;
  int unsigned closing_decisions;

  initial begin
    fine_values = 0;
    closing_decisions = 0;
    allocations = 0;
    decisions = 0;
    advances = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      allocations += (harness.dut.allocate != '0);
      decisions += (harness.decided != '0);
      advances += (slot_advance != '0);
      closing_decisions += harness.closing && (harness.dut.closing != '0);
      if (harness.dut.allocate != '0) begin
        for (int pixel = 0; pixel < RegionPixels; pixel++) begin
          fine_values += (harness.dut.fine_now[pixel] != FineNone);
        end
      end
    end
  end

  // Stamps come from a small window, so decisions often hit a waiting slot
  logic [StampWidth-1:0] stamp;

  initial begin
    rst_n = 1'b0;
    bcast = '0;
    enable = 1'b0;
    disc = '0;
    force_hit = '0;
    force_cycle = 1'b0;
    window_cycle = '0;
    window_valid = 1'b0;
    cfg_write = '0;
    cfg_data = '0;
    slot_advance = '0;
    drop_matched = 1'b0;
    resync = 1'b0;
    stamp = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      stamp = stamp + 1'b1;
      bcast = '0;
      bcast.stamp = stamp;
      bcast.decide_valid = ($urandom_range(2) != 0);
      bcast.decide_stamp = stamp - StampWidth'($urandom_range(8));
      bcast.first_tag = TagWidth'($urandom);
      bcast.tag_count = TagCountWidth'($urandom_range(4));
      bcast.flush = ($urandom_range(499) == 0);
      bcast.close_valid = ($urandom_range(3) == 0);
      bcast.close_tag = bcast.first_tag;
      enable = ($urandom_range(19) != 0);
      disc = RegionPixels'($urandom);
      force_hit = ($urandom_range(9) == 0) ? RegionPixels'($urandom) : '0;
      // Every cycle here is a crossing edge, so a valid window forces at once
      window_valid = ($urandom_range(3) != 0);
      window_cycle = window_valid ? FineWidth'(FineCycles - 1) : FineWidth'($urandom_range(15));
      force_cycle = window_valid || ($urandom_range(1) == 0);
      cfg_write = ($urandom_range(99) == 0) ? RegionPixels'($urandom) : '0;
      for (int index = 0; index < RegionSize; index++) begin
        cfg_data[index] = nd_pixel_config_t'($urandom);
        cfg_data[index].mask = ($urandom_range(3) == 0);
      end
      resync = ($urandom_range(29) == 0);
      drop_matched = resync || ($urandom_range(199) == 0);

      // Advance only matched slots, never past their run
      for (int index = 0; index < RegionSlots; index++) begin
        slot_advance[index] = '0;
        if ((harness.slot[index].state == SlotMatched) && ($urandom_range(2) == 0)) begin
          slot_advance[index] = TagCountWidth'($urandom_range(harness.slot[index].count));
        end
      end
    end

    $display("allocations %0d, decisions %0d, advances %0d, fine values %0d, closing decisions %0d",
             allocations, decisions, advances, fine_values, closing_decisions);
    if ((allocations == 0) || (decisions == 0) || (advances == 0) || (fine_values == 0)
        || (closing_decisions == 0)) begin
      $error("stimulus did not reach every slot transition");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
