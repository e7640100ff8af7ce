// Gather engine, core queue and tag tracking of one core.
// Closes are counted on the crossing clock. Once a tag has closed, we take a
// snapshot of the slots that match it and move them, lowest scan position
// first, one per cycle into the queue, then write the end-of-tag entry. Tags
// taken from a slot are held as pending updates until the next crossing edge,
// and the match sees each slot through them, so a slot can be gathered for
// consecutive tags within one crossing and never twice for one tag. We keep a
// running count of the pixel hits held in the queue and the chain stage, so a
// flush knows how many it drops without looking at the entries. The tags
// before a resync's restart tag are scanned in the same way, but their slots
// are only advanced and their hits counted as dropped.

`include "nd_assert.svh"

module nd_core_ctrl
  import nd_pkg::*;
(
    input logic clk_bx_i,
    input logic clk_core_i,
    input logic rst_ni,
    input logic crossing_stb_i,
    input logic column_enable_i,
    input logic is_top_i,
    input logic [CoreRowWidth-1:0] core_row_i,
    input nd_bcast_t bcast_i,
    input logic resync_i,
    input nd_slot_view_t [CoreRegions-1:0][RegionSlots-1:0] slot_i,
    output logic [CoreRegions-1:0][RegionSlots-1:0][TagCountWidth-1:0] slot_advance_o,
    input logic readback_valid_i,
    input nd_chain_item_t readback_item_i,
    input logic in_valid_i,
    output logic in_ready_o,
    input nd_chain_item_t in_item_i,
    output logic out_valid_o,
    input logic out_ready_i,
    output nd_chain_item_t out_item_o,
    output logic [CoreReadDropWidth-1:0] read_dropped_o,
    output logic [CoreHeldHitsWidth-1:0] dropped_o,
    output logic busy_o
);

  localparam int unsigned CoreSlots = CoreRegions * RegionSlots;
  localparam int unsigned ScanWidth = $clog2(CoreSlots);
  localparam int unsigned GroupCount = CoreRegions;
  // Close and gather counts, two's complement like the resync's closed count
  localparam int unsigned TotalWidth = ClosedCountWidth;
  localparam int unsigned QueueDepth = CoreQueueDepth;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam logic [TotalWidth-1:0] AllTagsClosed = TotalWidth'(NumTags);

  // Queue entries leave out the core row, which is added at the queue output
  typedef struct packed {
    nd_item_kind_e kind;
    logic [TagWidth-1:0] tag;
    logic [RegionIndexWidth-1:0] region;
    logic [RegionPixels-1:0][TotWidth-1:0] tot;
    logic [StampLowWidth-1:0] stamp_low;
    logic [RegionPixels-1:0][FineWidth-1:0] fine;
  } queue_entry_t;

  typedef enum logic {
    GatherIdle,
    GatherScan
  } gather_state_e;

  // Region index of a scan position: quarter-cores TL, TR, BL, BR, and inside
  // each the regions (0,0), (0,1), (1,0), (1,1)
  function automatic logic [RegionIndexWidth-1:0] scan_region(
      input logic [RegionIndexWidth-1:0] position);
    logic [RegionInCoreWidth-1:0] region_row;
    logic [RegionInCoreWidth-1:0] region_col;
    region_row = {position[3], position[1]};
    region_col = {position[2], position[0]};
    return {region_row, region_col};
  endfunction

  // Tag tracking on the crossing clock
  // A resync restarts the core at the builder's next tag and replays the tags
  // from there that the word counts as closed. The builder passes a disabled
  // column without waiting for closes, so the restart tag can lie ahead of
  // them. The count then starts below zero, and the closes of the tags before
  // the restart bring it up to zero.
  logic [TagWidth-1:0] close_next_d, close_next_q;
  logic [TotalWidth-1:0] close_total_d, close_total_q;
  logic [TotalWidth-1:0] gather_total_d, gather_total_q;
  logic [TotalWidth-1:0] outstanding;
  nd_resync_data_t resync_data;
  logic [TagWidth-1:0] restart_tag;
  logic restart_ahead;

  assign resync_data   = bcast_i.op.data;
  assign restart_tag   = resync_data.restart_tag;
  assign restart_ahead = resync_data.closed[TotalWidth-1];

  // A column enabled again is not read until its resync, which can come over
  // a hundred crossings later when many columns wait for theirs. Its cores
  // stall on the full link while the closes go on, so the count would pass
  // every tag and wrap. We hold it at that bound instead, because the resync
  // replaces it. Elsewhere a tag closes again only after every core has
  // gathered it, so the bound is never reached.
  logic close_counted;

  assign outstanding   = close_total_q - gather_total_q;
  assign close_counted = bcast_i.close_valid && (outstanding < AllTagsClosed);

  always_comb begin
    close_next_d  = close_next_q;
    close_total_d = close_total_q;

    if (bcast_i.close_valid) begin
      close_next_d = bcast_i.close_tag + 1'b1;
    end
    if (close_counted) begin
      close_total_d = close_total_q + 1'b1;
    end

    // The core side restarts its own count from zero at the same edge
    if (resync_i) begin
      close_total_d = resync_data.closed;
    end
  end

  always_ff @(posedge clk_bx_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_next_q  <= '0;
      close_total_q <= '0;
    end else begin
      close_next_q  <= close_next_d;
      close_total_q <= close_total_d;
    end
  end

  // Restart
  logic flush;
  logic resync_now;

  assign resync_now = crossing_stb_i && resync_i;
  assign flush = resync_now || !column_enable_i;

  // Gather engine
  gather_state_e gather_state_d, gather_state_q;
  logic [TagWidth-1:0] gather_tag_d, gather_tag_q;
  logic owed;
  logic passing;
  logic [TagWidth:0] pass_left_d, pass_left_q;
  logic [CoreSlots-1:0] match_now;
  logic [CoreSlots-1:0] match_d, match_q;
  logic [GroupCount-1:0] group_any;
  logic [RegionIndexWidth-1:0] first_group;
  logic [RegionSlots-1:0] group_bits;
  logic [SlotIndexWidth-1:0] first_slot;
  logic [ScanWidth-1:0] first_index;
  logic select_d, select_q;
  logic end_of_tag_d, end_of_tag_q;
  logic [ScanWidth-1:0] select_index_d, select_index_q;
  logic [TagWidth-1:0] stage_tag_d, stage_tag_q;
  logic stage_passed_d, stage_passed_q;
  logic [QueueCountWidth-1:0] queue_count;
  logic queue_room;
  logic [CoreRegions-1:0][RegionSlots-1:0][TagCountWidth-1:0] pending_d, pending_q;

  assign owed = (outstanding != '0);

  // Tags left to pass before the restart tag
  assign passing = (pass_left_q != '0);

  // Effective view: a slot matches the tag once its pending updates are taken off
  for (genvar position = 0; position < CoreRegions; position++) begin : gen_match_region
    localparam logic [RegionIndexWidth-1:0] Region = scan_region(4'(position));
    for (genvar slot = 0; slot < RegionSlots; slot++) begin : gen_match_slot
      logic [TagCountWidth-1:0] pending;
      assign pending = pending_q[Region][slot];
      assign match_now[position*RegionSlots+slot] = (slot_i[Region][slot].state == SlotMatched)
          && (pending < slot_i[Region][slot].count)
          && ((slot_i[Region][slot].first_tag + TagWidth'(pending)) == gather_tag_q);
    end
  end

  // Lowest remaining match, found per region group and then inside the group
  for (genvar group = 0; group < GroupCount; group++) begin : gen_group
    assign group_any[group] = |match_q[group*RegionSlots+:RegionSlots];
  end

  always_comb begin
    first_group = '0;
    for (int group = GroupCount - 1; group >= 0; group--) begin
      if (group_any[group]) begin
        first_group = 4'(group);
      end
    end
    group_bits = match_q[first_group*RegionSlots+:RegionSlots];
    first_slot = '0;
    for (int slot = RegionSlots - 1; slot >= 0; slot--) begin
      if (group_bits[slot]) begin
        first_slot = SlotIndexWidth'(slot);
      end
    end
    first_index = {first_group, first_slot};
  end

  // Room for the entry in the read stage and one more
  assign queue_room = (queue_count + QueueCountWidth'(select_q || end_of_tag_q))
      < QueueCountWidth'(QueueDepth);

  always_comb begin
    gather_state_d = gather_state_q;
    gather_tag_d = gather_tag_q;
    gather_total_d = gather_total_q;
    match_d = match_q;
    select_d = 1'b0;
    end_of_tag_d = 1'b0;
    select_index_d = select_index_q;
    stage_tag_d = stage_tag_q;
    stage_passed_d = stage_passed_q;
    pass_left_d = pass_left_q;

    case (gather_state_q)
      GatherIdle: begin
        // Wait for the last record's pending update before taking a snapshot
        if (owed && !select_q) begin
          match_d = match_now;
          gather_state_d = GatherScan;
        end
      end
      GatherScan: begin
        if (queue_room) begin
          stage_tag_d = gather_tag_q;
          stage_passed_d = passing;
          if (|group_any) begin
            select_d = 1'b1;
            select_index_d = first_index;
            match_d[first_index] = 1'b0;
          end else begin
            // The builder has passed this column for a tag before the restart
            end_of_tag_d   = !passing;
            gather_tag_d   = gather_tag_q + 1'b1;
            gather_total_d = gather_total_q + 1'b1;
            gather_state_d = GatherIdle;
            if (passing) begin
              pass_left_d = pass_left_q - 1'b1;
            end
          end
        end
      end
    endcase

    // A disabled column keeps up with the closes and gathers nothing
    if (!column_enable_i) begin
      gather_state_d = GatherIdle;
      gather_tag_d = close_next_q;
      gather_total_d = close_total_q;
      pass_left_d = '0;
      select_d = 1'b0;
      end_of_tag_d = 1'b0;
    end
    // With the restart ahead of the closes, we start at the next tag to close
    // and pass the tags up to the restart
    if (resync_now) begin
      gather_state_d = GatherIdle;
      gather_tag_d = restart_tag;
      gather_total_d = '0;
      pass_left_d = '0;
      if (restart_ahead) begin
        gather_tag_d   = restart_tag + TagWidth'(resync_data.closed);
        gather_total_d = resync_data.closed;
        pass_left_d    = (TagWidth + 1)'(-resync_data.closed);
      end
      select_d = 1'b0;
      end_of_tag_d = 1'b0;
    end
  end

  // Read stage
  nd_slot_view_t selected_view;
  logic [RegionIndexWidth-1:0] selected_region;
  logic [SlotIndexWidth-1:0] selected_slot;
  queue_entry_t queue_entry;
  logic queue_push;

  assign selected_region = scan_region(select_index_q[ScanWidth-1:SlotIndexWidth]);
  assign selected_slot   = select_index_q[SlotIndexWidth-1:0];
  assign selected_view   = slot_i[selected_region][selected_slot];

  always_comb begin
    queue_entry.kind = select_q ? ItemRecord : ItemDone;
    queue_entry.tag = stage_tag_q;
    queue_entry.region = select_q ? selected_region : '0;
    queue_entry.tot = select_q ? selected_view.tot : '0;
    queue_entry.stamp_low = select_q ? selected_view.stamp_low : '0;
    queue_entry.fine = select_q ? selected_view.fine : '0;
  end

  assign queue_push = ((select_q && !stage_passed_q) || end_of_tag_q) && !flush;

  // Pending updates, handed to the regions at the crossing edge
  // A disable keeps the updates of the records already queued until the next
  // edge, where the regions drop the slots. A slot gathered for its last tag
  // then frees without a count, as it would at a resync, because its record
  // is counted in the queue. A slot passed for a tag before the restart is
  // advanced in the same way, and its hits are counted here.
  always_comb begin
    pending_d = crossing_stb_i ? '0 : pending_q;
    if (select_q && !flush) begin
      pending_d[selected_region][selected_slot] =
          (crossing_stb_i ? '0 : pending_q[selected_region][selected_slot]) + 1'b1;
    end
    if (resync_now) begin
      pending_d = '0;
    end
  end

  assign slot_advance_o = pending_q;

  always_ff @(posedge clk_core_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_state_q <= GatherIdle;
      gather_tag_q <= '0;
      gather_total_q <= '0;
      match_q <= '0;
      select_q <= 1'b0;
      end_of_tag_q <= 1'b0;
      select_index_q <= '0;
      stage_tag_q <= '0;
      stage_passed_q <= 1'b0;
      pass_left_q <= '0;
      pending_q <= '0;
    end else begin
      gather_state_q <= gather_state_d;
      gather_tag_q <= gather_tag_d;
      gather_total_q <= gather_total_d;
      match_q <= match_d;
      select_q <= select_d;
      end_of_tag_q <= end_of_tag_d;
      select_index_q <= select_index_d;
      stage_tag_q <= stage_tag_d;
      stage_passed_q <= stage_passed_d;
      pass_left_q <= pass_left_d;
      pending_q <= pending_d;
    end
  end

  // Core queue
  localparam int unsigned QueueWidth = $bits(queue_entry_t);

  logic queue_in_ready;
  logic queue_valid;
  logic queue_pop;
  queue_entry_t queue_head;
  nd_chain_item_t queue_item;

  nd_fifo #(
      .WIDTH(QueueWidth),
      .DEPTH(QueueDepth)
  ) u_queue (
      .clk_i      (clk_core_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_valid_i (queue_push),
      .in_ready_o (queue_in_ready),
      .in_data_i  (queue_entry),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_head),
      .count_o    (queue_count)
  );

  always_comb begin
    queue_item.kind = queue_head.kind;
    queue_item.tag = queue_head.tag;
    queue_item.core_row = core_row_i;
    queue_item.region = queue_head.region;
    queue_item.tot = queue_head.tot;
    queue_item.stamp_low = queue_head.stamp_low;
    queue_item.fine = queue_head.fine;
  end

  // Chain stage
  logic chain_busy;
  logic [CoreReadDropWidth-1:0] read_drop_now;
  logic [TagWidth-1:0] chain_restart_tag;

  assign chain_restart_tag = resync_now ? restart_tag : close_next_q;

  nd_core_chain u_chain (
      .clk_i           (clk_core_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush),
      .restart_tag_i   (chain_restart_tag),
      .is_top_i        (is_top_i),
      .queue_valid_i   (queue_valid),
      .queue_item_i    (queue_item),
      .queue_pop_o     (queue_pop),
      .readback_valid_i(readback_valid_i && column_enable_i),
      .readback_item_i (readback_item_i),
      .in_valid_i      (in_valid_i),
      .in_ready_o      (in_ready_o),
      .in_item_i       (in_item_i),
      .out_valid_o     (out_valid_o),
      .out_ready_i     (out_ready_i),
      .out_item_o      (out_item_o),
      .read_dropped_o  (read_drop_now),
      .busy_o          (chain_busy)
  );

  // Hits held
  // Records move from the queue to the chain stage inside the core, so only
  // pushes into the queue, records from the core above and records to the core
  // below change the count. A flush drops what would be held after the cycle,
  // which includes a record taken from above in that cycle, because the core
  // above has let it go. A slot passed for a tag before the restart is
  // counted as dropped in the cycle it is selected.
  logic [CoreHeldHitsWidth-1:0] held_d, held_q;
  logic [CoreHeldHitsWidth-1:0] held_next;
  logic [CoreHeldHitsWidth-1:0] held_in;
  logic [CoreHeldHitsWidth-1:0] held_out;
  logic [CoreHeldHitsWidth-1:0] drop_now;
  logic [CoreHeldHitsWidth-1:0] drop_total;
  logic [CoreHeldHitsWidth-1:0] drop_pending_d, drop_pending_q;
  logic [CoreHeldHitsWidth-1:0] passed_hits;
  logic taken_from_above;
  logic given_below;

  assign taken_from_above = in_valid_i && in_ready_o && (in_item_i.kind == ItemRecord);
  assign given_below = out_valid_o && out_ready_i && (out_item_o.kind == ItemRecord);

  always_comb begin
    held_in = '0;
    if (queue_push && (queue_entry.kind == ItemRecord)) begin
      held_in = CoreHeldHitsWidth'(nd_record_hits(queue_entry.tot));
    end
    if (taken_from_above) begin
      held_in = held_in + CoreHeldHitsWidth'(nd_record_hits(in_item_i.tot));
    end
    held_out = given_below ? CoreHeldHitsWidth'(nd_record_hits(out_item_o.tot)) : '0;
  end

  assign passed_hits = (select_q && stage_passed_q) ? CoreHeldHitsWidth'(nd_record_hits(
      selected_view.tot
  )) : '0;

  assign held_next = held_q + held_in - held_out;
  assign held_d = flush ? '0 : held_next;
  assign drop_now = flush ? held_next : passed_hits;

  // A disable flushes between crossing edges and passed slots are counted one
  // a cycle, so the count waits here for the next edge, where the crossing
  // clock takes it
  assign drop_total = drop_pending_q + drop_now;
  assign drop_pending_d = crossing_stb_i ? '0 : drop_total;
  assign dropped_o = drop_total;

  // Dropped readbacks wait for the edge in the same way
  logic [CoreReadDropWidth-1:0] read_drop_total;
  logic [CoreReadDropWidth-1:0] read_drop_pending_d, read_drop_pending_q;

  assign read_drop_total = read_drop_pending_q + read_drop_now;
  assign read_drop_pending_d = crossing_stb_i ? '0 : read_drop_total;
  assign read_dropped_o = read_drop_total;

  always_ff @(posedge clk_core_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      drop_pending_q <= '0;
      read_drop_pending_q <= '0;
    end else begin
      held_q <= held_d;
      drop_pending_q <= drop_pending_d;
      read_drop_pending_q <= read_drop_pending_d;
    end
  end

  // Work for the core clock, all from registers
  assign busy_o = owed || (gather_state_q != GatherIdle) || select_q
      || end_of_tag_q || queue_valid || (pending_q != '0) || chain_busy
      || (drop_pending_q != '0) || (read_drop_pending_q != '0);

  // Assertions
  logic unused_bcast;
  assign unused_bcast = ^{bcast_i.stamp, bcast_i.decide_stamp, bcast_i.flush, bcast_i.op,
                         resync_data.reserved};

`ifndef SYNTHESIS
  // Checker state: a tag is marked at its close and unmarked when it appears
  // in a decision again, which only happens after it was released and reissued
  logic [NumTags-1:0] closed_check_q;

  always_ff @(posedge clk_bx_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_check_q <= '0;
    end else begin
      for (int tag = 0; tag < NumTags; tag++) begin
        for (int offset = 0; offset < WindowMax; offset++) begin
          if (bcast_i.decide_valid && (TagCountWidth'(offset) < bcast_i.tag_count)
              && (bcast_i.first_tag + TagWidth'(offset) == TagWidth'(tag))) begin
            closed_check_q[tag] <= 1'b0;
          end
        end
        if (bcast_i.close_valid && (bcast_i.close_tag == TagWidth'(tag))) begin
          closed_check_q[tag] <= 1'b1;
        end
      end
    end
  end

  // Checker state: the column was disabled and its resync has not yet come
  // with it enabled again, so the builder does not read it
  logic resync_wait_check_q;

  always_ff @(posedge clk_bx_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resync_wait_check_q <= 1'b0;
    end else if (!column_enable_i) begin
      resync_wait_check_q <= 1'b1;
    end else if (resync_i) begin
      resync_wait_check_q <= 1'b0;
    end
  end

  // Checker state: the tags before a restart that lies ahead of the closes,
  // from the resync until a decision names them again after their close
  logic [NumTags-1:0] passed_check_q;
  logic [NumTags-1:0] passed_closed_check_q;

  always_ff @(posedge clk_bx_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_check_q <= '0;
      passed_closed_check_q <= '0;
    end else if (resync_i) begin
      passed_closed_check_q <= '0;
      for (int offset = 1; offset <= NumTags; offset++) begin
        passed_check_q[restart_tag-TagWidth'(offset)] <=
            ($signed(resync_data.closed) <= -$signed(TotalWidth'(offset)));
      end
    end else begin
      for (int tag = 0; tag < NumTags; tag++) begin
        for (int offset = 0; offset < WindowMax; offset++) begin
          if (bcast_i.decide_valid && (TagCountWidth'(offset) < bcast_i.tag_count)
              && (bcast_i.first_tag + TagWidth'(offset) == TagWidth'(tag))
              && passed_closed_check_q[tag]) begin
            passed_check_q[tag] <= 1'b0;
            passed_closed_check_q[tag] <= 1'b0;
          end
        end
        if (bcast_i.close_valid && (bcast_i.close_tag == TagWidth'(tag))) begin
          passed_closed_check_q[tag] <= passed_check_q[tag];
        end
      end
    end
  end
`endif

  `ND_ASSERT(closes_in_order_a, bcast_i.close_valid |-> (bcast_i.close_tag == close_next_q),
             clk_bx_i, rst_ni)
  `ND_ASSERT(
      gather_closed_only_a,
      ((gather_state_q == GatherIdle) && (gather_state_d == GatherScan)) |-> closed_check_q[gather_tag_q],
      clk_core_i, rst_ni)
  `ND_ASSERT(outstanding_in_range_a, outstanding <= AllTagsClosed, clk_core_i, rst_ni)
  `ND_ASSERT(close_held_only_in_resync_wait_a,
             (bcast_i.close_valid && !close_counted) |-> resync_wait_check_q, clk_bx_i, rst_ni)
  `ND_ASSERT(pass_left_in_range_a, pass_left_q <= (TagWidth + 1)'(NumTags), clk_core_i, rst_ni)
  `ND_ASSERT(passed_not_gathered_a, queue_push |-> !passed_check_q[stage_tag_q], clk_core_i, rst_ni)
  `ND_ASSERT(passed_only_before_restart_a,
             (select_q && stage_passed_q) |-> passed_check_q[stage_tag_q], clk_core_i, rst_ni)
  `ND_ASSERT(queue_never_overflows_a, queue_push |-> queue_in_ready, clk_core_i, rst_ni)
  `ND_ASSERT(
      selected_slot_matches_a,
      select_q |-> ((selected_view.state == SlotMatched) && (pending_q[selected_region][selected_slot] < selected_view.count) && ((selected_view.first_tag + TagWidth'(pending_q[selected_region][selected_slot])) == stage_tag_q)),
      clk_core_i, rst_ni)
  `ND_ASSERT_KNOWN(control_known_a, {crossing_stb_i, column_enable_i, resync_i, in_valid_i,
                                     out_ready_i, readback_valid_i}, clk_core_i, rst_ni)
  `ND_ASSERT(
      held_in_range_a,
      held_q <= CoreHeldHitsWidth'(RegionPixels) * (CoreHeldHitsWidth'(queue_count) + CoreHeldHitsWidth'(ChainStageDepth)),
      clk_core_i, rst_ni)
  `ND_ASSERT(held_empty_a, (!queue_valid && !out_valid_o) |-> (held_q == '0), clk_core_i, rst_ni)
  `ND_ASSERT(held_never_below_zero_a, held_out <= held_q + held_in, clk_core_i, rst_ni)
  `ND_ASSERT(drop_by_flush_or_pass_a, (drop_now != '0) |-> (flush || (select_q && stage_passed_q)),
             clk_core_i, rst_ni)
  `ND_ASSERT(drop_total_no_wrap_a, drop_total >= drop_pending_q, clk_core_i, rst_ni)
  `ND_ASSERT(one_read_drop_per_crossing_a, (read_drop_now != '0) |-> (read_drop_pending_q == '0),
             clk_core_i, rst_ni)
  `ND_COVER(queue_full_c, !queue_in_ready, clk_core_i, rst_ni)
  `ND_COVER(read_drop_waits_for_edge_c, (read_drop_now != '0) && !crossing_stb_i, clk_core_i,
            rst_ni)
  `ND_COVER(drop_held_c, drop_now != '0, clk_core_i, rst_ni)
  `ND_COVER(drop_waits_for_edge_c, (drop_now != '0) && !crossing_stb_i, clk_core_i, rst_ni)
  `ND_COVER(drop_takes_from_above_c, flush && taken_from_above, clk_core_i, rst_ni)
  `ND_COVER(gather_at_edge_c, select_q && crossing_stb_i, clk_core_i, rst_ni)
  `ND_COVER(tags_beyond_queue_c, owed && (outstanding > TotalWidth'(QueueDepth)), clk_core_i,
            rst_ni)
  `ND_COVER(restart_ahead_c, passing, clk_core_i, rst_ni)
  `ND_COVER(close_held_c, bcast_i.close_valid && !close_counted, clk_bx_i, rst_ni)
  `ND_COVER(passed_slot_counted_c, select_q && stage_passed_q && !flush, clk_core_i, rst_ni)
  `ND_COVER(fine_record_queued_c,
            queue_push && select_q && (selected_view.fine != {RegionPixels{FineNone}}), clk_core_i,
            rst_ni)

endmodule
