// One 8x8-pixel core: sixteen region buffers, the gather engine and the
// column chain stage. The regions run on a crossing clock that pulses once per
// crossing, the rest on a core clock that runs only while the core has work.
// The broadcast word arrives with its crossing strobe and is kept in the
// core's own copy, which the regions apply at the next crossing edge.
// Operations for this core (pixel configuration, counter reads, injection,
// resync) are decoded from that copy. A third clock runs every cycle while a
// pixel of the core has fine_enable, for the fine capture and its window cycle.

`include "nd_assert.svh"

module nd_core
  import nd_pkg::*;
(
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    input  logic                                                           crossing_stb_i,
    input  nd_bcast_t                                                      bcast_i,
    input  logic           [     CoreRowWidth-1:0]                         core_row_i,
    input  logic           [     CoreColWidth-1:0]                         core_col_i,
    input  logic                                                           is_top_i,
    input  logic                                                           column_enable_i,
    input  logic           [CoreSize*CoreSize-1:0]                         disc_i,
    output logic           [CoreSize*CoreSize-1:0][         TrimWidth-1:0] trim_o,
    output logic           [CoreSize*CoreSize-1:0]                         inject_o,
    input  logic                                                           in_valid_i,
    output logic                                                           in_ready_o,
    input  nd_chain_item_t                                                 in_item_i,
    output logic                                                           out_valid_o,
    input  logic                                                           out_ready_i,
    output nd_chain_item_t                                                 out_item_o,
    output logic                                                           hitor_o,
    output logic           [CoreHitCountWidth-1:0]                         stored_o,
    output logic           [CoreHitCountWidth-1:0]                         lost_o,
    output logic           [    CoreDropParts-1:0][CoreDropCountWidth-1:0] dropped_o,
    output logic           [CoreReadDropWidth-1:0]                         read_dropped_o
);

  localparam int unsigned RegionCols = CoreSize / RegionSize;
  localparam int unsigned CounterWidth = RegDataWidth;
  localparam int unsigned CrossingCountWidth = 7;
  localparam int unsigned RegionCountWidth = 3;

  // Word copy
  // The copy loads only at crossing edges and the regions take it at the next
  // one, so the paths from it into the regions are the only ones that may use
  // the twelve cycles of a crossing. It resets to a word with the column
  // disabled, which the first edge after reset applies.
  logic clk_bx;
  nd_bcast_t word_q;
  logic enable_q;

  always_ff @(posedge clk_bx or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q   <= '0;
      enable_q <= 1'b0;
    end else begin
      word_q   <= bcast_i;
      enable_q <= column_enable_i;
    end
  end

  // Operation decode
  logic op_in_column;
  logic op_in_core_row;
  logic pixel_write;
  logic pixel_read;
  logic count_read;
  logic resync;
  logic inject;
  logic [PixelInCoreWidth-1:0] op_row_in_core;
  logic [InjectMaskWidth-1:0] op_row_mask;
  logic [InjectMaskWidth-1:0] op_col_mask;

  assign op_in_column = enable_q && (word_q.op.column == core_col_i);
  assign op_in_core_row = (word_q.op.row[PixelRowWidth-1:3] == core_row_i);
  assign op_row_in_core = word_q.op.row[PixelInCoreWidth-1:0];
  assign pixel_write = (word_q.op.op == BcastPixWrite) && (word_q.op.column == core_col_i)
      && (word_q.op.all_rows || op_in_core_row);
  assign pixel_read = (word_q.op.op == BcastPixRead) && op_in_column && op_in_core_row;
  assign count_read = (word_q.op.op == BcastCountRead) && op_in_column
      && (word_q.op.row[CoreRowWidth-1:0] == core_row_i);
  assign resync = (word_q.op.op == BcastResync) && (word_q.op.column == core_col_i);
  assign inject = (word_q.op.op == BcastInject);
  assign op_row_mask = word_q.op.data[InjectMaskWidth-1:0];
  assign op_col_mask = word_q.op.data[2*InjectMaskWidth-1:InjectMaskWidth];

  // Clocks
  // Both gates stay open while reset is asserted. Verilator disables a check
  // only at a tick of its own clock, so without edges in reset a check begun
  // on a gated clock before reset would outlive it.
  logic clk_core;
  logic core_busy;
  logic crossing_enable;
  logic core_enable;

  assign crossing_enable = crossing_stb_i || !rst_ni;

  nd_clock_gate u_crossing_gate (
      .clk_i    (clk_i),
      .en_i     (crossing_enable),
      .test_en_i(1'b0),
      .clk_o    (clk_bx)
  );

  // The core clock runs for anything held in registers, and in the cycle an
  // item or an operation for this core arrives, so that it is taken at once.
  assign core_enable = !rst_ni || core_busy || in_valid_i
      || (crossing_stb_i && (pixel_read || count_read || resync));

  nd_clock_gate u_core_gate (
      .clk_i    (clk_i),
      .en_i     (core_enable),
      .test_en_i(1'b0),
      .clk_o    (clk_core)
  );

  // Fine capture clock
  // It also runs at the edge that applies a write of fine_enable, so the
  // window counter and the level registers start with the first window that
  // the new selection covers.
  logic clk_fine;
  logic fine_selected;
  logic fine_write;
  logic fine_enable;
  nd_pixel_config_t [CoreRegions-1:0][RegionPixels-1:0] region_cfg;

  always_comb begin
    fine_selected = 1'b0;
    for (int region = 0; region < CoreRegions; region++) begin
      for (int pixel = 0; pixel < RegionPixels; pixel++) begin
        fine_selected = fine_selected || region_cfg[region][pixel].fine_enable;
      end
    end
  end
  assign fine_write = pixel_write
      && (word_q.op.data[PixelConfigWidth-1] || word_q.op.data[2*PixelConfigWidth-1]);
  assign fine_enable = !rst_ni || fine_selected || (crossing_stb_i && fine_write);

  nd_clock_gate u_fine_gate (
      .clk_i    (clk_i),
      .en_i     (fine_enable),
      .test_en_i(1'b0),
      .clk_o    (clk_fine)
  );

  // Window cycle
  // The counter restarts after every strobe, so in the strobe's own cycle it
  // holds the cycles since the edge before, less one. Only 11 there makes a
  // 12-cycle window. It saturates and starts saturated, so a late strobe and
  // the first strobe after reset give no valid window.
  localparam logic [FineWidth-1:0] WindowCycleLast = FineWidth'(FineCycles - 1);
  localparam logic [FineWidth-1:0] WindowCycleFull = '1;

  logic [FineWidth-1:0] window_cycle_d, window_cycle_q;
  logic window_valid;

  always_comb begin
    window_cycle_d = window_cycle_q;
    if (crossing_stb_i) begin
      window_cycle_d = '0;
    end else if (window_cycle_q != WindowCycleFull) begin
      window_cycle_d = window_cycle_q + 1'b1;
    end
  end

  always_ff @(posedge clk_fine or negedge rst_ni) begin
    if (!rst_ni) begin
      window_cycle_q <= WindowCycleFull;
    end else begin
      window_cycle_q <= window_cycle_d;
    end
  end

  assign window_valid = (window_cycle_q == WindowCycleLast);

  // Digital injection
  // The broadcast forces the selected pixels at the edge of its own crossing,
  // and the masks are kept for the remaining width-1 crossings.
  logic [InjectWidthWidth-1:0] inject_left_d, inject_left_q;
  logic [InjectMaskWidth-1:0] inject_row_mask_q;
  logic [InjectMaskWidth-1:0] inject_col_mask_q;
  logic digital_now;
  logic force_held;
  logic [InjectMaskWidth-1:0] force_row_mask;
  logic [InjectMaskWidth-1:0] force_col_mask;

  assign digital_now = inject && word_q.op.digital;
  assign force_held = (inject_left_q != '0);
  assign force_row_mask = digital_now ? op_row_mask : inject_row_mask_q;
  assign force_col_mask = digital_now ? op_col_mask : inject_col_mask_q;

  always_comb begin
    inject_left_d = force_held ? inject_left_q - 1'b1 : '0;
    if (digital_now) begin
      inject_left_d = (word_q.op.width == '0) ? '0 : word_q.op.width - 1'b1;
    end
  end

  // Cycle by cycle the forced level rises in the window cycle of the fine
  // phase and stays high through the last forced crossing. It is high at the
  // crossing edge whatever the phase, as the crossing sample sees it. A new
  // injection ends the one before at its own window, as it does for the
  // crossing samples. The regions apply it to the pixels they force.
  logic [FinePhaseWidth-1:0] fine_phase;
  logic force_cycle;

  assign fine_phase  = word_q.op.row[FinePhaseWidth-1:0];
  assign force_cycle = digital_now ? (window_cycle_q >= fine_phase) : force_held;

  always_ff @(posedge clk_bx or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_left_q <= '0;
      inject_row_mask_q <= '0;
      inject_col_mask_q <= '0;
    end else begin
      inject_left_q <= inject_left_d;
      if (digital_now) begin
        inject_row_mask_q <= op_row_mask;
        inject_col_mask_q <= op_col_mask;
      end
    end
  end

  // Analog injection
  // The pulses come from registers, so that no glitch reaches the front end
  // while the word changes. They are taken from the arriving word, one
  // crossing before it is applied, so that the pulse ends at the edge of the
  // injection crossing.
  logic analog_next;
  logic [InjectMaskWidth-1:0] analog_row_mask;
  logic [InjectMaskWidth-1:0] analog_col_mask;
  logic [CoreSize*CoreSize-1:0] inject_d;
  logic [CoreSize*CoreSize-1:0] inject_q;

  always_ff @(posedge clk_bx or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_q <= '0;
    end else begin
      inject_q <= inject_d;
    end
  end

  assign inject_o = inject_q;
  assign analog_next = (bcast_i.op.op == BcastInject) && !bcast_i.op.digital;
  assign analog_row_mask = bcast_i.op.data[InjectMaskWidth-1:0];
  assign analog_col_mask = bcast_i.op.data[2*InjectMaskWidth-1:InjectMaskWidth];

  // Regions
  nd_slot_view_t [CoreRegions-1:0][RegionSlots-1:0] region_slots;
  logic [CoreRegions-1:0][RegionSlots-1:0][TagCountWidth-1:0] region_advance;
  logic [CoreRegions-1:0][RegionCountWidth-1:0] region_stored;
  logic [CoreRegions-1:0][RegionCountWidth-1:0] region_lost;
  logic [CoreRegions-1:0][RegionDropCountWidth-1:0] region_dropped;
  logic [CoreRegions-1:0] region_hitor;
  logic drop_matched;

  // A resync drops the matched slots at its own edge, and a disabled column
  // keeps dropping them
  assign drop_matched = resync || !enable_q;

  for (genvar region = 0; region < CoreRegions; region++) begin : gen_region
    localparam int unsigned RegionRow = region / RegionCols;
    localparam int unsigned RegionCol = region % RegionCols;

    logic [RegionPixels-1:0] disc;
    logic [RegionPixels-1:0] force_hit;
    logic [RegionPixels-1:0] cfg_write;
    logic [RegionPixels-1:0] analog_pulse;
    nd_pixel_config_t [RegionSize-1:0] cfg_data;

    for (genvar pixel = 0; pixel < RegionPixels; pixel++) begin : gen_pixel
      localparam int unsigned Row = RegionRow * RegionSize + pixel / RegionSize;
      localparam int unsigned Col = RegionCol * RegionSize + pixel % RegionSize;
      localparam int unsigned Index = Row * CoreSize + Col;

      logic inject_enable;
      assign inject_enable = region_cfg[region][pixel].inject_enable;

      assign disc[pixel] = disc_i[Index];
      assign force_hit[pixel] = (digital_now || force_held) && inject_enable
          && force_row_mask[Row] && force_col_mask[Col];
      assign analog_pulse[pixel] = analog_next && inject_enable && analog_row_mask[Row]
          && analog_col_mask[Col];
      assign cfg_write[pixel] = pixel_write && (word_q.op.pair == PairInCoreWidth'(RegionCol))
          && (word_q.op.all_rows || (op_row_in_core == PixelInCoreWidth'(Row)));
      assign trim_o[Index] = region_cfg[region][pixel].trim;
      assign inject_d[Index] = analog_pulse[pixel];
    end

    for (genvar col = 0; col < RegionSize; col++) begin : gen_cfg_data
      assign cfg_data[col] = word_q.op.data[col*PixelConfigWidth+:PixelConfigWidth];
    end

    nd_region_buffer u_region (
        .clk_bx_i      (clk_bx),
        .clk_fine_i    (clk_fine),
        .rst_ni        (rst_ni),
        .bcast_i       (word_q),
        .enable_i      (enable_q),
        .disc_i        (disc),
        .force_i       (force_hit),
        .force_cycle_i (force_cycle),
        .window_cycle_i(window_cycle_q),
        .window_valid_i(window_valid),
        .cfg_write_i   (cfg_write),
        .cfg_data_i    (cfg_data),
        .cfg_o         (region_cfg[region]),
        .slot_o        (region_slots[region]),
        .slot_advance_i(region_advance[region]),
        .drop_matched_i(drop_matched),
        .resync_i      (resync),
        .stored_o      (region_stored[region]),
        .lost_o        (region_lost[region]),
        .dropped_o     (region_dropped[region]),
        .hitor_o       (region_hitor[region])
    );
  end

  // Per-crossing sums
  // The dropped hits leave as partial counts of four regions each, the first
  // with the records a flush dropped, which the column adds with the other
  // cores' counts. A sum of eight or sixteen regions on the way to the output
  // had missed its budget.
  localparam int unsigned PartRegions = CoreRegions / CoreDropParts;

  logic [CrossingCountWidth-1:0] stored_sum;
  logic [CrossingCountWidth-1:0] lost_sum;
  logic [CoreDropParts-1:0][CoreDropCountWidth-1:0] dropped_parts;
  logic [CoreDropCountWidth-1:0] dropped_sum;
  logic [CoreHeldHitsWidth-1:0] queue_dropped;
  logic [CoreHeldHitsWidth-1:0] queue_dropped_q;

  always_comb begin
    stored_sum = '0;
    lost_sum = '0;
    dropped_parts = '0;
    dropped_parts[0] = CoreDropCountWidth'(queue_dropped_q);
    for (int region = 0; region < CoreRegions; region++) begin
      stored_sum = stored_sum + CrossingCountWidth'(region_stored[region]);
      lost_sum = lost_sum + CrossingCountWidth'(region_lost[region]);
      dropped_parts[region/PartRegions] = dropped_parts[region/PartRegions]
          + CoreDropCountWidth'(region_dropped[region]);
    end
  end

  always_comb begin
    dropped_sum = '0;
    for (int part = 0; part < CoreDropParts; part++) begin
      dropped_sum = dropped_sum + dropped_parts[part];
    end
  end

  assign stored_o  = stored_sum;
  assign lost_o    = lost_sum;
  assign dropped_o = dropped_parts;
  assign hitor_o   = |region_hitor;

  // Hit counters
  // The sums of the last edge are added at the next one. A read takes the
  // counter with those sums included, so it covers every crossing before its own.
  logic [CounterWidth-1:0] stored_count_d, stored_count_q;
  logic [CounterWidth-1:0] lost_count_d, lost_count_q;
  logic [CounterWidth-1:0] dropped_count_d, dropped_count_q;

  assign stored_count_d  = stored_count_q + CounterWidth'(stored_sum);
  assign lost_count_d    = lost_count_q + CounterWidth'(lost_sum);
  assign dropped_count_d = dropped_count_q + CounterWidth'(dropped_sum);

  always_ff @(posedge clk_bx or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_count_q  <= '0;
      lost_count_q    <= '0;
      dropped_count_q <= '0;
    end else begin
      stored_count_q  <= stored_count_d;
      lost_count_q    <= lost_count_d;
      dropped_count_q <= dropped_count_d;
    end
  end

  // Readback items
  logic readback_valid;
  nd_chain_item_t readback_item;
  logic [RegionIndexWidth-1:0] read_region;
  logic read_row_in_region;
  nd_pixel_config_t [RegionPixels-1:0] read_cfg;
  logic [RegDataWidth-1:0] pixel_data;
  logic [RegDataWidth-1:0] count_data;
  nd_readback_kind_e count_kind;
  nd_count_select_e count_select;

  assign read_region = {op_row_in_core[2:1], word_q.op.pair};
  assign read_row_in_region = op_row_in_core[0];
  assign read_cfg = region_cfg[read_region];
  assign pixel_data = read_row_in_region ? {read_cfg[3], read_cfg[2]} : {read_cfg[1], read_cfg[0]};
  assign count_select = nd_count_select_e'(word_q.op.data[CountSelectWidth-1:0]);

  always_comb begin
    case (count_select)
      CountStored: begin
        count_kind = ReadbackStored;
        count_data = stored_count_d;
      end
      CountLost: begin
        count_kind = ReadbackLost;
        count_data = lost_count_d;
      end
      default: begin
        count_kind = ReadbackDropped;
        count_data = dropped_count_d;
      end
    endcase
  end
  assign readback_valid = crossing_stb_i && (pixel_read || count_read);

  always_comb begin
    readback_item = '0;
    readback_item.kind = ItemReadback;
    readback_item.core_row = core_row_i;
    if (pixel_read) begin
      readback_item.tag = {2'b00, read_row_in_region, 2'(ReadbackPixel)};
      readback_item.region = read_region;
      readback_item.tot = pixel_data;
    end else begin
      readback_item.tag = {3'b000, 2'(count_kind)};
      readback_item.region = '0;
      readback_item.tot = count_data;
    end
  end

  // Gather engine and chain stage
  logic [CoreReadDropWidth-1:0] read_dropped;

  nd_core_ctrl u_ctrl (
      .clk_bx_i        (clk_bx),
      .clk_core_i      (clk_core),
      .rst_ni          (rst_ni),
      .crossing_stb_i  (crossing_stb_i),
      .column_enable_i (enable_q),
      .is_top_i        (is_top_i),
      .core_row_i      (core_row_i),
      .bcast_i         (word_q),
      .resync_i        (resync),
      .slot_i          (region_slots),
      .slot_advance_o  (region_advance),
      .readback_valid_i(readback_valid),
      .readback_item_i (readback_item),
      .in_valid_i      (in_valid_i),
      .in_ready_o      (in_ready_o),
      .in_item_i       (in_item_i),
      .out_valid_o     (out_valid_o),
      .out_ready_i     (out_ready_i),
      .out_item_o      (out_item_o),
      .read_dropped_o  (read_dropped),
      .dropped_o       (queue_dropped),
      .busy_o          (core_busy)
  );

  // Records dropped by a flush, taken at the crossing edge like the region counts
  logic drop_edge_q;

  always_ff @(posedge clk_bx or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_dropped_q <= '0;
      drop_edge_q <= 1'b0;
    end else begin
      queue_dropped_q <= queue_dropped;
      drop_edge_q <= drop_matched;
    end
  end

  // Dropped reads
  // A read reaches the chain only in the cycle of the crossing strobe, and a
  // disable's drops wait for it, so the crossing clock takes the count at that
  // edge and holds it for the crossing sums, as the region counts are held.
  logic [CoreReadDropWidth-1:0] read_dropped_q;

  always_ff @(posedge clk_bx or negedge rst_ni) begin
    if (!rst_ni) begin
      read_dropped_q <= '0;
    end else begin
      read_dropped_q <= read_dropped;
    end
  end

  assign read_dropped_o = read_dropped_q;

  // Assertions
  // The regions take the word copy through a path of a whole crossing
  `ND_ASSERT(word_copy_held_a, crossing_stb_i |=> !crossing_stb_i [* CyclesPerCrossing - 1], clk_i,
             rst_ni)
  `ND_ASSERT(disabled_chain_empty_a, !enable_q |=> !out_valid_o, clk_i, rst_ni)
  `ND_ASSERT(item_taken_when_clocked_a, (in_valid_i && in_ready_o) |-> core_enable, clk_i, rst_ni)
  `ND_ASSERT_KNOWN(inputs_known_a, {crossing_stb_i, column_enable_i, is_top_i, in_valid_i,
                                    out_ready_i}, clk_i, rst_ni)
  `ND_ASSERT(drop_only_at_strobe_a, (read_dropped != '0) |-> (crossing_stb_i || !enable_q), clk_i,
             rst_ni)
  // The core's own part also counts the slots passed for tags before a restart
  `ND_ASSERT(hits_dropped_by_flush_only_a, (region_dropped != '0) |-> drop_edge_q, clk_i, rst_ni)
  `ND_ASSERT(hits_dropped_in_range_a, dropped_sum <= CoreDropCountWidth'(CoreDropMax), clk_i,
             rst_ni)
  `ND_COVER(core_clock_idle_c, !core_enable, clk_i, rst_ni)

  // The configuration limits the fine phase, so an injection never names a
  // cycle past the window
  `ND_ASSERT(fine_phase_in_window_a, digital_now |-> (fine_phase <= FinePhaseWidth'(FinePhaseMax)),
             clk_i, rst_ni)

  // Capture clock and fine values
  // The selection and the slots change only at crossing edges, so their checks
  // run on the crossing clock. The others run on the capture clock, once for
  // all regions, which keeps a core without selected pixels free of them.
`ifndef SYNTHESIS
  logic [CoreRegions-1:0] fine_value_fault;
  logic [CoreRegions-1:0] fine_short_fault;
  logic [CoreRegions-1:0] fine_kept_fault;

  for (genvar region = 0; region < CoreRegions; region++) begin : gen_fine_check
    assign fine_value_fault[region] = |gen_region[region].u_region.fine_value_fault;
    assign fine_short_fault[region] = gen_region[region].u_region.fine_short_fault;
    assign fine_kept_fault[region]  = |gen_region[region].u_region.fine_kept_fault;
  end
`endif

  `ND_ASSERT(fine_clock_when_selected_a, fine_selected |-> fine_enable, clk_bx, rst_ni)
  `ND_ASSERT(fine_window_restarts_a, crossing_stb_i |=> (window_cycle_q == '0), clk_fine, rst_ni)
  `ND_ASSERT(fine_value_needs_leading_a, fine_value_fault == '0, clk_fine, rst_ni)
  `ND_ASSERT(fine_none_after_short_window_a, fine_short_fault == '0, clk_fine, rst_ni)
  `ND_ASSERT(fine_kept_with_slot_a, fine_kept_fault == '0, clk_bx, rst_ni)
  `ND_COVER(fine_window_long_c, crossing_stb_i && fine_selected && !window_valid, clk_fine, rst_ni)
  `ND_COVER(fine_injection_phase_c, digital_now && fine_selected && (fine_phase != '0), clk_fine,
            rst_ni)

endmodule
