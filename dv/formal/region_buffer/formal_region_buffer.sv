// Formal harness of nd_region_buffer: slot allocation, the slot life cycle and
// the fine values and stamp bits a slot keeps

`include "nd_assert.svh"

module formal_region_buffer
  import nd_pkg::*;
(
    input logic                                                   clk_i,
    input logic                                                   rst_ni,
    input nd_bcast_t                                              bcast_i,
    input logic                                                   enable_i,
    input logic             [RegionPixels-1:0]                    disc_i,
    input logic             [RegionPixels-1:0]                    force_i,
    input logic                                                   force_cycle_i,
    input logic             [   FineWidth-1:0]                    window_cycle_i,
    input logic                                                   window_valid_i,
    input logic             [RegionPixels-1:0]                    cfg_write_i,
    input nd_pixel_config_t [  RegionSize-1:0]                    cfg_data_i,
    input logic             [ RegionSlots-1:0][TagCountWidth-1:0] slot_advance_i,
    input logic                                                   drop_matched_i,
    input logic                                                   resync_i
);

  typedef logic [TagWidth+TagCountWidth-1:0] run_t;

  nd_pixel_config_t [RegionPixels-1:0] cfg;
  nd_slot_view_t    [ RegionSlots-1:0] slot;
  logic             [             2:0] stored;
  logic             [             2:0] lost;
  logic                                hitor;

  nd_region_buffer dut (
      .clk_bx_i      (clk_i),
      .clk_fine_i    (clk_i),
      .rst_ni        (rst_ni),
      .bcast_i       (bcast_i),
      .enable_i      (enable_i),
      .disc_i        (disc_i),
      .force_i       (force_i),
      .force_cycle_i (force_cycle_i),
      .window_cycle_i(window_cycle_i),
      .window_valid_i(window_valid_i),
      .cfg_write_i   (cfg_write_i),
      .cfg_data_i    (cfg_data_i),
      .cfg_o         (cfg),
      .slot_o        (slot),
      .slot_advance_i(slot_advance_i),
      .drop_matched_i(drop_matched_i),
      .resync_i      (resync_i),
      .stored_o      (stored),
      .lost_o        (lost),
      .hitor_o       (hitor)
  );

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  start_in_reset_m :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // The core drops matched slots at every resync, and a close is the first
  // tag of its word's run
  resync_drops_m :
  assume property (@(posedge clk_i) !resync_i || drop_matched_i);
  close_heads_run_m :
  assume property (@(posedge clk_i) !bcast_i.close_valid || !bcast_i.decide_valid
      || (bcast_i.tag_count == '0) || (bcast_i.first_tag == bcast_i.close_tag));

  // Leading edges after masking
  logic [RegionPixels-1:0] sample;
  logic [RegionPixels-1:0] sample_q;
  logic [RegionPixels-1:0] leading;

  for (genvar pixel = 0; pixel < RegionPixels; pixel++) begin : gen_sample
    assign sample[pixel] = (disc_i[pixel] || force_i[pixel]) && !cfg[pixel].mask;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
    end else begin
      sample_q <= sample;
    end
  end

  assign leading = enable_i ? (sample & ~sample_q) : '0;

  // Slot rules of this edge
  // The stamp of a waiting slot is wider than the tag run of the slot view,
  // so we read it from the label register.
  logic [RegionSlots-1:0] freed;
  logic [RegionSlots-1:0] decided;
  logic [RegionSlots-1:0] free_after;
  logic [RegionSlots-1:0] expected_allocate;
  logic closing;
  run_t decided_run;

  // At a resync of an enabled column a decided slot gives up the tag that the
  // word closes
  assign closing = resync_i && enable_i && bcast_i.close_valid;
  always_comb begin
    decided_run = {bcast_i.first_tag, bcast_i.tag_count};
    if (closing) begin
      decided_run = '0;
      if (bcast_i.tag_count > 1) begin
        decided_run = {bcast_i.first_tag + 1'b1, bcast_i.tag_count - 1'b1};
      end
    end
  end

  for (genvar index = 0; index < RegionSlots; index++) begin : gen_rule
    logic waiting;
    logic matched;
    logic stamp_hit;

    assign waiting = (slot[index].state == SlotWaiting);
    assign matched = (slot[index].state == SlotMatched);
    assign stamp_hit = bcast_i.decide_valid && (dut.label_q[index] == bcast_i.decide_stamp);

    assign freed[index] = (matched && (drop_matched_i || (slot_advance_i[index] >= slot[index].count)))
        || (waiting && (bcast_i.flush || (stamp_hit && (decided_run[TagCountWidth-1:0] == '0))));
    assign decided[index] = waiting && !bcast_i.flush && stamp_hit
        && (decided_run[TagCountWidth-1:0] != '0);
    assign free_after[index] = (slot[index].state == SlotFree) || freed[index];

    // The core advances only matched slots, and never past their run
    advance_legal_m :
    assume property (@(posedge clk_i) !rst_ni || (slot_advance_i[index] == '0)
        || (matched && (slot_advance_i[index] <= slot[index].count)));
  end

  // Lowest slot free after this edge
  assign expected_allocate = (leading != '0) ? (free_after & (~free_after + 1'b1)) : '0;

  // Pixels that may carry a fine value: a leading edge, fine_enable and a
  // 12-cycle window
  logic [RegionPixels-1:0] timed;

  for (genvar pixel = 0; pixel < RegionPixels; pixel++) begin : gen_timed
    assign timed[pixel] = leading[pixel] && cfg[pixel].fine_enable && window_valid_i;
  end

  // Previous edge
  logic                                                 previous_valid_q;
  logic           [ RegionSlots-1:0]                    allocated_q;
  logic           [ RegionSlots-1:0]                    freed_q;
  logic           [ RegionSlots-1:0]                    decided_q;
  nd_slot_state_e [ RegionSlots-1:0]                    state_q;
  logic           [ RegionSlots-1:0][   StampWidth-1:0] label_q;
  nd_slot_view_t  [ RegionSlots-1:0]                    view_q;
  logic           [ RegionSlots-1:0][TagCountWidth-1:0] advance_q;
  logic           [  StampWidth-1:0]                    stamp_q;
  run_t                                                 decided_run_q;
  logic           [RegionPixels-1:0]                    timed_q;
  logic           [ RegionSlots-1:0]                    written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_valid_q <= 1'b0;
      allocated_q <= '0;
      freed_q <= '0;
      decided_q <= '0;
      state_q <= '0;
      label_q <= '0;
      view_q <= '0;
      advance_q <= '0;
      stamp_q <= '0;
      decided_run_q <= '0;
      timed_q <= '0;
      written_q <= '0;
    end else begin
      previous_valid_q <= 1'b1;
      allocated_q <= dut.allocate;
      freed_q <= freed;
      decided_q <= decided;
      for (int index = 0; index < RegionSlots; index++) begin
        state_q[index] <= slot[index].state;
      end
      label_q <= dut.label_q;
      view_q <= slot;
      advance_q <= slot_advance_i;
      stamp_q <= bcast_i.stamp;
      decided_run_q <= decided_run;
      timed_q <= timed;
      written_q <= written_q | dut.allocate;
    end
  end

  // Allocation
  allocate_only_free_a :
  assert property (@(posedge clk_i) !rst_ni || ((dut.allocate & ~free_after) == '0));
  one_allocation_a :
  assert property (@(posedge clk_i) !rst_ni || ((dut.allocate & (dut.allocate - 1'b1)) == '0));
  lowest_free_slot_a :
  assert property (@(posedge clk_i) !rst_ni || (dut.allocate == expected_allocate));

  // Slot life cycle
  for (genvar index = 0; index < RegionSlots; index++) begin : gen_cycle
    logic allocated;
    logic was_free;
    logic was_matched;
    logic kept_waiting;
    run_t run;
    run_t advanced_run;

    assign allocated = previous_valid_q && allocated_q[index];
    assign was_free = (state_q[index] == SlotFree) || freed_q[index];
    assign was_matched = (state_q[index] == SlotMatched) && !freed_q[index];
    assign kept_waiting = (state_q[index] == SlotWaiting) && !freed_q[index] && !decided_q[index];
    assign run = {slot[index].first_tag, slot[index].count};
    assign advanced_run = {
      view_q[index].first_tag + TagWidth'(advance_q[index]), view_q[index].count - advance_q[index]
    };

    state_encoding_a :
    assert property (@(posedge clk_i) !rst_ni || (slot[index].state inside {SlotFree, SlotWaiting, SlotMatched}));
    allocated_waits_a :
    assert property (@(posedge clk_i) !rst_ni || !allocated
        || ((slot[index].state == SlotWaiting) && (dut.label_q[index] == stamp_q)));
    free_stays_free_a :
    assert property (@(posedge clk_i) !rst_ni || !previous_valid_q || allocated || !was_free
        || (slot[index].state == SlotFree));
    decision_matches_a :
    assert property (@(posedge clk_i) !rst_ni || !previous_valid_q || allocated || !decided_q[index]
        || ((slot[index].state == SlotMatched) && (run == decided_run_q)));
    waiting_holds_a :
    assert property (@(posedge clk_i) !rst_ni || !previous_valid_q || allocated || !kept_waiting
        || ((slot[index].state == SlotWaiting) && (dut.label_q[index] == label_q[index])));
    matched_advances_a :
    assert property (@(posedge clk_i) !rst_ni || !previous_valid_q || allocated || !was_matched
        || ((slot[index].state == SlotMatched) && (run == advanced_run)));

    // Fine values and stamp bits are written only at allocation, with the
    // stamp's low bits and no value for a pixel that cannot carry one. They
    // are data without a reset, so a slot never allocated is left out.
    fine_kept_a :
    assert property (@(posedge clk_i) !rst_ni || !previous_valid_q || allocated
        || !written_q[index]
        || ((slot[index].fine == view_q[index].fine)
            && (slot[index].stamp_low == view_q[index].stamp_low)));
    stamp_bits_at_allocation_a :
    assert property (@(posedge clk_i) !rst_ni || !allocated
        || (slot[index].stamp_low == stamp_q[StampLowWidth-1:0]));
    for (genvar pixel = 0; pixel < RegionPixels; pixel++) begin : gen_fine
      fine_none_untimed_a :
      assert property (@(posedge clk_i) !rst_ni || !allocated || timed_q[pixel]
          || (slot[index].fine[pixel] == FineNone));
    end
  end

endmodule
