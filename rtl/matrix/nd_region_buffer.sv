// Hit buffer of one 2x2-pixel region.
// At every crossing edge the four pixels are sampled after masking and
// digital injection, and all leading edges of the crossing share the lowest
// slot that is free once this edge's frees are applied. A slot stays waiting
// until its stamp is decided, then either frees or holds its tag run until the
// core has gathered it for every tag. ToT counts the crossings a pixel stays
// high after its leading edge, saturating at 15. A drop of the matched slots
// counts the pixel hits of every slot that still had tags to give, and so does
// a slot decided by a resync's word for the tag that word closes.
// Pixels with fine_enable are also followed on the capture clock, which runs
// every cycle while the core has such a pixel. Each one keeps the window cycle
// of its last rise, and a slot takes those values with its stamp's low bits
// when it is allocated and keeps them until it is allocated again.

`include "nd_assert.svh"

module nd_region_buffer
  import nd_pkg::*;
(
    input  logic                                                           clk_bx_i,
    input  logic                                                           clk_fine_i,
    input  logic                                                           rst_ni,
    input  nd_bcast_t                                                      bcast_i,
    input  logic                                                           enable_i,
    input  logic             [        RegionPixels-1:0]                    disc_i,
    input  logic             [        RegionPixels-1:0]                    force_i,
    input  logic                                                           force_cycle_i,
    input  logic             [           FineWidth-1:0]                    window_cycle_i,
    input  logic                                                           window_valid_i,
    input  logic             [        RegionPixels-1:0]                    cfg_write_i,
    input  nd_pixel_config_t [          RegionSize-1:0]                    cfg_data_i,
    output nd_pixel_config_t [        RegionPixels-1:0]                    cfg_o,
    output nd_slot_view_t    [         RegionSlots-1:0]                    slot_o,
    input  logic             [         RegionSlots-1:0][TagCountWidth-1:0] slot_advance_i,
    input  logic                                                           drop_matched_i,
    input  logic                                                           resync_i,
    output logic             [ RegionHitCountWidth-1:0]                    stored_o,
    output logic             [ RegionHitCountWidth-1:0]                    lost_o,
    output logic             [RegionDropCountWidth-1:0]                    dropped_o,
    output logic                                                           hitor_o
);

  localparam int unsigned PixelCountWidth = 3;
  localparam logic [TotWidth-1:0] TotFull = TotWidth'(TotMax);
  localparam logic [TotWidth-1:0] TotFirst = TotWidth'(1);

  typedef logic [RegionPixels-1:0][TotWidth-1:0] tot_set_t;

  // Per-pixel configuration
  nd_pixel_config_t [RegionPixels-1:0] cfg_q;

  always_ff @(posedge clk_bx_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else begin
      for (int pixel = 0; pixel < RegionPixels; pixel++) begin
        if (cfg_write_i[pixel]) begin
          cfg_q[pixel] <= cfg_data_i[pixel%RegionSize];
        end
      end
    end
  end

  assign cfg_o = cfg_q;

  // Sampling and leading edges
  logic [RegionPixels-1:0] unmasked;
  logic [RegionPixels-1:0] hitor_enabled;
  logic [RegionPixels-1:0] fine_enabled;
  logic [RegionPixels-1:0] sample;
  logic [RegionPixels-1:0] sample_q;
  logic [RegionPixels-1:0] leading;
  logic                    any_leading;

  for (genvar pixel = 0; pixel < RegionPixels; pixel++) begin : gen_pixel
    assign unmasked[pixel] = !cfg_q[pixel].mask;
    assign hitor_enabled[pixel] = cfg_q[pixel].hitor_enable;
    assign fine_enabled[pixel] = cfg_q[pixel].fine_enable;
  end

  assign sample = (disc_i | force_i) & unmasked;
  assign leading = enable_i ? (sample & ~sample_q) : '0;
  assign any_leading = |leading;

  // Fine capture
  // The level of the crossing edge's own cycle goes straight to the slot, so
  // a rise in the window's last cycle is not missed. The level register is
  // loaded at the crossing edge too, with the old configuration, which can
  // only clear it, so it never hides the first rise of a selected pixel.
  typedef logic [RegionPixels-1:0][FineWidth-1:0] fine_set_t;

  logic      [RegionPixels-1:0] level;
  logic      [RegionPixels-1:0] level_q;
  logic      [RegionPixels-1:0] rise;
  fine_set_t                    value_q;
  fine_set_t                    fine_now;

  assign level = (disc_i | (force_i & {RegionPixels{force_cycle_i}})) & unmasked & fine_enabled;
  assign rise  = level & ~level_q;

  always_ff @(posedge clk_fine_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else begin
      level_q <= level;
    end
  end

  // Values are data, written by every rise before a leading edge can read them
  always_ff @(posedge clk_fine_i) begin
    for (int pixel = 0; pixel < RegionPixels; pixel++) begin
      if (rise[pixel]) begin
        value_q[pixel] <= window_cycle_i;
      end
    end
  end

  always_comb begin
    for (int pixel = 0; pixel < RegionPixels; pixel++) begin
      fine_now[pixel] = FineNone;
      if (leading[pixel] && fine_enabled[pixel] && window_valid_i) begin
        fine_now[pixel] = rise[pixel] ? window_cycle_i : value_q[pixel];
      end
    end
  end

  // Slot state
  // The label holds the stamp while a slot waits for its decision and the tag
  // run {first_tag, count} once it is matched.
  nd_slot_state_e [  RegionSlots-1:0]                    state_q;
  nd_slot_state_e [  RegionSlots-1:0]                    state_d;
  logic           [  RegionSlots-1:0][   StampWidth-1:0] label_q;
  logic           [  RegionSlots-1:0][   StampWidth-1:0] label_d;
  tot_set_t       [  RegionSlots-1:0]                    tot_q;
  tot_set_t       [  RegionSlots-1:0]                    tot_d;
  fine_set_t      [  RegionSlots-1:0]                    fine_q;
  logic           [  RegionSlots-1:0][StampLowWidth-1:0] stamp_low_q;
  logic           [  RegionSlots-1:0][ RegionPixels-1:0] counting_q;
  logic           [  RegionSlots-1:0][ RegionPixels-1:0] counting_d;
  nd_slot_state_e [  RegionSlots-1:0]                    state_freed;
  logic           [  RegionSlots-1:0][   StampWidth-1:0] label_freed;
  logic           [  RegionSlots-1:0]                    free_after;
  logic           [  RegionSlots-1:0]                    allocate;
  logic           [  RegionSlots-1:0]                    owing;
  logic           [  RegionSlots-1:0]                    closing;

  // Run of a decision at a resync
  // The core restarts after the close that the resync's word carries, so it
  // never gathers that tag, which is the first of the word's run. A slot
  // decided by the word keeps only the later tags. A disabled column drops the
  // whole run at the next edge instead, where it is counted once.
  logic                                                  drop_closing;
  logic                                                  closing_taken;
  logic           [     TagWidth-1:0]                    decided_first;
  logic           [TagCountWidth-1:0]                    decided_count;

  assign drop_closing  = resync_i && enable_i && bcast_i.close_valid;
  assign closing_taken = drop_closing && (bcast_i.tag_count != '0);
  assign decided_first = bcast_i.first_tag + TagWidth'(closing_taken);
  assign decided_count = bcast_i.tag_count - TagCountWidth'(closing_taken);

  // Frees and decisions of this edge
  for (genvar slot = 0; slot < RegionSlots; slot++) begin : gen_update
    logic [TagWidth-1:0] first_tag;
    logic [TagCountWidth-1:0] count;
    logic [TagCountWidth-1:0] advance;

    assign first_tag = label_q[slot][TagWidth+TagCountWidth-1:TagCountWidth];
    assign count = label_q[slot][TagCountWidth-1:0];
    assign advance = slot_advance_i[slot];

    logic decided;
    assign decided = (state_q[slot] == SlotWaiting) && !bcast_i.flush && bcast_i.decide_valid
        && (label_q[slot] == bcast_i.decide_stamp);

    always_comb begin
      state_freed[slot] = state_q[slot];
      label_freed[slot] = label_q[slot];

      case (state_q[slot])
        SlotMatched: begin
          if (drop_matched_i || (advance >= count)) begin
            state_freed[slot] = SlotFree;
          end else begin
            label_freed[slot] = StampWidth'({first_tag + TagWidth'(advance), count - advance});
          end
        end
        SlotWaiting: begin
          if (bcast_i.flush) begin
            state_freed[slot] = SlotFree;
          end else if (decided) begin
            if (decided_count == '0) begin
              state_freed[slot] = SlotFree;
            end else begin
              state_freed[slot] = SlotMatched;
              label_freed[slot] = StampWidth'({decided_first, decided_count});
            end
          end
        end
        default: begin
          state_freed[slot] = SlotFree;
        end
      endcase
    end

    assign free_after[slot] = (state_freed[slot] == SlotFree);

    // A slot whose last tag was gathered frees at this edge anyway, so a drop
    // does not count it
    assign owing[slot] = (state_q[slot] == SlotMatched) && (advance < count);
    assign closing[slot] = decided && closing_taken;
  end

  // Lowest free slot
  always_comb begin
    allocate = '0;
    for (int slot = RegionSlots - 1; slot >= 0; slot--) begin
      if (free_after[slot]) begin
        allocate = '0;
        allocate[slot] = any_leading;
      end
    end
  end

  // Allocation and ToT counting
  for (genvar slot = 0; slot < RegionSlots; slot++) begin : gen_slot
    always_comb begin
      state_d[slot] = state_freed[slot];
      label_d[slot] = label_freed[slot];
      tot_d[slot] = tot_q[slot];
      counting_d[slot] = '0;

      if (allocate[slot]) begin
        state_d[slot] = SlotWaiting;
        label_d[slot] = bcast_i.stamp;
        counting_d[slot] = leading;
        for (int pixel = 0; pixel < RegionPixels; pixel++) begin
          tot_d[slot][pixel] = leading[pixel] ? TotFirst : '0;
        end
      end else if (!free_after[slot]) begin
        for (int pixel = 0; pixel < RegionPixels; pixel++) begin
          counting_d[slot][pixel] = counting_q[slot][pixel] && sample[pixel];
          if (counting_d[slot][pixel] && (tot_q[slot][pixel] != TotFull)) begin
            tot_d[slot][pixel] = tot_q[slot][pixel] + 1'b1;
          end
        end
      end
    end

    assign slot_o[slot].state = state_q[slot];
    assign slot_o[slot].first_tag = label_q[slot][TagWidth+TagCountWidth-1:TagCountWidth];
    assign slot_o[slot].count = label_q[slot][TagCountWidth-1:0];
    assign slot_o[slot].tot = tot_q[slot];
    assign slot_o[slot].stamp_low = stamp_low_q[slot];
    assign slot_o[slot].fine = fine_q[slot];
  end

  // Per-edge counts
  logic [     PixelCountWidth-1:0] leading_count;
  logic                            stored;
  logic [     PixelCountWidth-1:0] stored_q;
  logic [     PixelCountWidth-1:0] lost_q;
  logic                            hitor_q;
  logic [RegionDropCountWidth-1:0] owed_hits;
  logic [RegionDropCountWidth-1:0] dropped_q;

  always_comb begin
    leading_count = '0;
    for (int pixel = 0; pixel < RegionPixels; pixel++) begin
      leading_count = leading_count + PixelCountWidth'(leading[pixel]);
    end
  end

  always_comb begin
    owed_hits = '0;
    for (int slot = 0; slot < RegionSlots; slot++) begin
      if (owing[slot] || closing[slot]) begin
        owed_hits = owed_hits + RegionDropCountWidth'(nd_record_hits(tot_q[slot]));
      end
    end
  end

  assign stored = |allocate;

  // Registers
  always_ff @(posedge clk_bx_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
      state_q <= {RegionSlots{SlotFree}};
      label_q <= '0;
      counting_q <= '0;
      stored_q <= '0;
      lost_q <= '0;
      dropped_q <= '0;
      hitor_q <= 1'b0;
    end else begin
      sample_q <= sample;
      state_q <= state_d;
      label_q <= label_d;
      counting_q <= counting_d;
      stored_q <= stored ? leading_count : '0;
      lost_q <= stored ? '0 : leading_count;
      // The drop comes last, because it arrives late from the column enable
      dropped_q <= drop_matched_i ? owed_hits : '0;
      hitor_q <= enable_i && |(sample & hitor_enabled);
    end
  end

  // Slot data
  // ToT values are data and only meaningful behind a slot state. Fine values
  // and stamp bits change only at allocation, so they leave with the slot
  // whatever the decision and the gather do to its label.
  always_ff @(posedge clk_bx_i) begin
    tot_q <= tot_d;
    for (int slot = 0; slot < RegionSlots; slot++) begin
      if (allocate[slot]) begin
        fine_q[slot] <= fine_now;
        stamp_low_q[slot] <= bcast_i.stamp[StampLowWidth-1:0];
      end
    end
  end

  // Closes and operations are handled by the core
  logic unused_bcast;
  assign unused_bcast = ^{bcast_i.close_valid, bcast_i.close_tag, bcast_i.op};

  assign stored_o = stored_q;
  assign lost_o = lost_q;
  assign dropped_o = dropped_q;
  assign hitor_o = hitor_q;

  // Assertions
  logic [ RegionSlots-1:0] in_use;
  logic [ RegionSlots-1:0] advanced;
  logic [ RegionSlots-1:0] advance_in_range;
  logic [RegionPixels-1:0] counting_once;

  for (genvar slot = 0; slot < RegionSlots; slot++) begin : gen_check
    assign in_use[slot] = (state_q[slot] != SlotFree);
    assign advanced[slot] = (slot_advance_i[slot] != '0);
    assign advance_in_range[slot] = (state_q[slot] == SlotMatched)
        && (slot_advance_i[slot] <= label_q[slot][TagCountWidth-1:0]);
  end

  for (genvar pixel = 0; pixel < RegionPixels; pixel++) begin : gen_pixel_check
    logic [RegionSlots-1:0] counting_slots;
    for (genvar slot = 0; slot < RegionSlots; slot++) begin : gen_slot_bit
      assign counting_slots[slot] = counting_q[slot][pixel];
    end
    assign counting_once[pixel] = $onehot0(counting_slots);
  end

  `ND_ASSERT(one_allocation_a, $onehot0(allocate), clk_bx_i, rst_ni)
  `ND_ASSERT(allocate_free_slot_a, (allocate & ~free_after) == '0, clk_bx_i, rst_ni)
  `ND_ASSERT(advance_matched_only_a, (advanced & ~advance_in_range) == '0, clk_bx_i, rst_ni)
  `ND_ASSERT(lost_only_when_full_a, (any_leading && !stored) |-> (free_after == '0), clk_bx_i,
             rst_ni)
  `ND_ASSERT(pixel_counts_once_a, &counting_once, clk_bx_i, rst_ni)
  `ND_ASSERT(owing_slot_holds_hits_a,
             ((owing | closing) != '0) |-> (owed_hits >= RegionDropCountWidth'($countones
             (owing | closing))), clk_bx_i, rst_ni)
  `ND_ASSERT(closing_only_at_drop_a, (closing != '0) |-> drop_matched_i, clk_bx_i, rst_ni)
  `ND_ASSERT(
      close_heads_decided_run_a,
      (drop_closing && bcast_i.decide_valid && (bcast_i.tag_count != '0)) |-> (bcast_i.first_tag == bcast_i.close_tag),
      clk_bx_i, rst_ni)
  `ND_ASSERT_KNOWN(inputs_known_a, {enable_i, disc_i, force_i, drop_matched_i, resync_i,
                                    slot_advance_i}, clk_bx_i, rst_ni)
  `ND_COVER(region_full_loss_c, any_leading && !stored, clk_bx_i, rst_ni)
  `ND_COVER(free_and_reuse_c, |(allocate & in_use), clk_bx_i, rst_ni)
  `ND_COVER(drop_counted_c, drop_matched_i && (owed_hits != '0), clk_bx_i, rst_ni)
  `ND_COVER(drop_keeps_waiting_c, drop_matched_i && |(in_use & ~free_after), clk_bx_i, rst_ni)
  `ND_COVER(closing_dropped_c, closing != '0, clk_bx_i, rst_ni)
  `ND_COVER(closing_keeps_later_c, |(closing & ~free_after), clk_bx_i, rst_ni)
  `ND_COVER(drop_skips_gathered_c, drop_matched_i && |(in_use & advanced & ~owing), clk_bx_i,
            rst_ni)

  // Fine values
  // The checks of the fine values are asserted by the core, once for all its
  // regions. Here they are only worked out.
`ifndef SYNTHESIS
  localparam logic [FineWidth-1:0] CycleLast = FineWidth'(FineCycles - 1);

  typedef logic [FineWidth*RegionPixels+StampLowWidth-1:0] slot_data_t;

  // Checker state: rises seen in the window so far, cleared at the end of
  // every window and while no pixel of the region is selected, and the slot
  // data of the last crossing edge with the slots that kept it
  logic       [RegionPixels-1:0] risen_check_q;
  slot_data_t [ RegionSlots-1:0] slot_data;
  slot_data_t [ RegionSlots-1:0] slot_data_check_q;
  logic       [ RegionSlots-1:0] slot_kept_check_q;
  logic       [RegionPixels-1:0] fine_value_fault;
  logic                          fine_short_fault;
  logic       [ RegionSlots-1:0] fine_kept_fault;

  for (genvar slot = 0; slot < RegionSlots; slot++) begin : gen_slot_data
    assign slot_data[slot] = {fine_q[slot], stamp_low_q[slot]};
    assign fine_kept_fault[slot] = slot_kept_check_q[slot]
        && (slot_data[slot] != slot_data_check_q[slot]);
  end

  always_ff @(posedge clk_fine_i or negedge rst_ni) begin
    if (!rst_ni) begin
      risen_check_q <= '0;
    end else begin
      if ((window_cycle_i >= CycleLast) || (fine_enabled == '0)) begin
        risen_check_q <= '0;
      end else begin
        risen_check_q <= risen_check_q | rise;
      end
    end
  end

  // The slot copy is taken on the crossing clock, which writes the slots. The
  // capture clock stops while the core has no selected pixel, and a slot can
  // be freed and taken again in that time.
  always_ff @(posedge clk_bx_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_kept_check_q <= '0;
    end else begin
      slot_kept_check_q <= in_use & ~allocate;
    end
  end

  always_ff @(posedge clk_bx_i) begin
    slot_data_check_q <= slot_data;
  end

  // A value needs a leading edge, a window cycle and a rise of its own window
  for (genvar pixel = 0; pixel < RegionPixels; pixel++) begin : gen_fine_check
    assign fine_value_fault[pixel] = ((fine_now[pixel] != FineNone)
        && (!leading[pixel] || (fine_now[pixel] > CycleLast)))
        || (leading[pixel] && fine_enabled[pixel] && window_valid_i && !rise[pixel]
        && !risen_check_q[pixel]);
  end

  assign fine_short_fault = !window_valid_i && (fine_now != {RegionPixels{FineNone}});
`endif

endmodule
