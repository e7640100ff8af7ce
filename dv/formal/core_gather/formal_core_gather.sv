// Formal harness of the gather: region buffers with the core's gather engine

`include "nd_assert.svh"

module formal_core_gather
  import nd_pkg::*;
#(
    parameter int unsigned REGIONS = 2
) (
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input logic                                                crossing_i,
    input logic                                                accept_i,
    input nd_bcast_t                                           bcast_i,
    input logic      [          REGIONS-1:0][RegionPixels-1:0] disc_i,
    input logic                                                out_ready_i,
    input logic      [$clog2(REGIONS+1)-1:0]                   watch_region_i,
    input logic      [   SlotIndexWidth-1:0]                   watch_slot_i,
    input logic      [         TagWidth-1:0]                   watch_tag_i
);

  localparam int unsigned CountWidth = TagWidth + 1;
  localparam logic [CountWidth-1:0] AllTags = CountWidth'(NumTags);

  // Reset in the first cycle, watched slot and tag fixed
  logic started_q = 1'b0;
  logic [$clog2(REGIONS+1)-1:0] watch_region_q;
  logic [SlotIndexWidth-1:0] watch_slot_q;
  logic [TagWidth-1:0] watch_tag_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    watch_region_q <= watch_region_i;
    watch_slot_q <= watch_slot_i;
    watch_tag_q <= watch_tag_i;
  end

  start_in_reset_m :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  watch_fixed_m :
  assume property (@(posedge clk_i) !started_q || ((watch_region_i == watch_region_q)
      && (watch_slot_i == watch_slot_q) && (watch_tag_i == watch_tag_q)));
  watch_real_region_m :
  assume property (@(posedge clk_i) watch_region_i < REGIONS);

  // Trigger side
  // Tags are accepted in order while fewer than 32 are held, close in order,
  // and a decision names only tags that are accepted and not closed before
  // this crossing. A tag is held until the core has written its end-of-tag
  // entry, which is earlier than the builder would release it.
  logic [TagWidth-1:0] close_next_q;
  logic [CountWidth-1:0] open_q;
  logic [CountWidth-1:0] held_q;
  logic tag_done;
  logic [TagWidth-1:0] run_offset;

  assign run_offset = bcast_i.first_tag - close_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_next_q <= '0;
      open_q <= '0;
      held_q <= '0;
    end else begin
      open_q <= open_q + CountWidth'(accept_i) - CountWidth'(crossing_i && bcast_i.close_valid);
      held_q <= held_q + CountWidth'(accept_i) - CountWidth'(tag_done);
      if (crossing_i && bcast_i.close_valid) begin
        close_next_q <= close_next_q + 1'b1;
      end
    end
  end

  accept_room_m :
  assume property (@(posedge clk_i) !accept_i || (held_q < AllTags));
  close_open_m :
  assume property (@(posedge clk_i) !bcast_i.close_valid
      || ((open_q != '0) && (bcast_i.close_tag == close_next_q)));
  decide_open_m :
  assume property (@(posedge clk_i) !bcast_i.decide_valid || (bcast_i.tag_count == '0)
      || ((bcast_i.tag_count <= TagCountWidth'(WindowMax))
          && ((CountWidth'(run_offset) + CountWidth'(bcast_i.tag_count)) <= open_q)));
  no_operation_m :
  assume property (@(posedge clk_i) bcast_i.op == '0);

  // Broadcast as seen at crossing edges
  // Regions and tag tracking are clocked on every cycle here. Between crossing
  // edges they get a word that changes no slot and closes nothing, which leaves
  // their slot state as it is.
  nd_bcast_t bcast;

  always_comb begin
    bcast = bcast_i;
    if (!crossing_i) begin
      bcast.decide_valid = 1'b0;
      bcast.close_valid = 1'b0;
      bcast.flush = 1'b0;
    end
  end

  // Core with REGIONS live regions, the rest empty
  nd_slot_view_t [CoreRegions-1:0][RegionSlots-1:0] slot;
  logic [CoreRegions-1:0][RegionSlots-1:0][TagCountWidth-1:0] advance;
  logic out_valid;
  nd_chain_item_t out_item;
  logic in_ready;
  logic busy;
  nd_slot_state_e [REGIONS-1:0][RegionSlots-1:0] state_next;
  logic [REGIONS-1:0][RegionSlots-1:0] allocate;
  logic [REGIONS-1:0][RegionSlots-1:0] free_after;

  for (genvar region = 0; region < CoreRegions; region++) begin : gen_region
    if (region < REGIONS) begin : gen_live
      nd_pixel_config_t [RegionPixels-1:0] cfg;
      logic [2:0] stored;
      logic [2:0] lost;
      logic hitor;

      nd_region_buffer u_region (
          .clk_bx_i      (clk_i),
          .clk_fine_i    (clk_i),
          .rst_ni        (rst_ni),
          .bcast_i       (bcast),
          .enable_i      (crossing_i),
          .disc_i        (disc_i[region]),
          .force_i       ('0),
          .force_cycle_i (1'b0),
          .window_cycle_i('0),
          .window_valid_i(1'b0),
          .cfg_write_i   ('0),
          .cfg_data_i    ('0),
          .cfg_o         (cfg),
          .slot_o        (slot[region]),
          .slot_advance_i(crossing_i ? advance[region] : '0),
          .drop_matched_i(1'b0),
          .resync_i      (1'b0),
          .stored_o      (stored),
          .lost_o        (lost),
          .hitor_o       (hitor)
      );

      assign state_next[region] = u_region.state_d;
      assign allocate[region]   = u_region.allocate;
      assign free_after[region] = u_region.free_after;
    end else begin : gen_empty
      assign slot[region] = '0;
    end
  end

  nd_core_ctrl u_ctrl (
      .clk_bx_i        (clk_i),
      .clk_core_i      (clk_i),
      .rst_ni          (rst_ni),
      .crossing_stb_i  (crossing_i),
      .column_enable_i (1'b1),
      .is_top_i        (1'b1),
      .core_row_i      ('0),
      .bcast_i         (bcast),
      .resync_i        (1'b0),
      .slot_i          (slot),
      .slot_advance_o  (advance),
      .readback_valid_i(1'b0),
      .readback_item_i ('0),
      .in_valid_i      (1'b0),
      .in_ready_o      (in_ready),
      .in_item_i       ('0),
      .out_valid_o     (out_valid),
      .out_ready_i     (out_ready_i),
      .out_item_o      (out_item),
      .busy_o          (busy)
  );

  // Gather events
  logic gathered;
  logic [RegionIndexWidth-1:0] gathered_region;
  logic [SlotIndexWidth-1:0] gathered_slot;
  logic [TagWidth-1:0] gathered_tag;

  assign gathered = u_ctrl.select_q && u_ctrl.queue_push;
  assign gathered_region = u_ctrl.selected_region;
  assign gathered_slot = u_ctrl.selected_slot;
  assign gathered_tag = u_ctrl.stage_tag_q;
  assign tag_done = u_ctrl.end_of_tag_q && u_ctrl.queue_push;

  // Watched slot and tag
  // The occupant of the watched slot is marked when a decision gives it a run
  // that holds the watched tag, and when it is gathered for that tag. A new
  // occupant starts unmarked.
  nd_slot_state_e watch_state;
  nd_slot_state_e watch_state_next;
  logic watch_allocated;
  logic watch_decided;
  logic watch_gathered;
  logic [TagWidth-1:0] watch_offset;
  logic watch_decided_q;
  logic watch_gathered_q;

  always_comb begin
    watch_state = SlotFree;
    watch_state_next = SlotFree;
    watch_allocated = 1'b0;
    for (int region = 0; region < int'(REGIONS); region++) begin
      if (watch_region_q == region) begin
        watch_state = slot[region][watch_slot_q].state;
        watch_state_next = state_next[region][watch_slot_q];
        watch_allocated = allocate[region][watch_slot_q];
      end
    end
  end

  assign watch_offset = watch_tag_q - bcast.first_tag;
  assign watch_decided = (watch_state == SlotWaiting) && (watch_state_next == SlotMatched)
      && (TagCountWidth'(watch_offset) < bcast.tag_count) && (watch_offset < TagWidth'(WindowMax));
  assign watch_gathered = gathered && (gathered_region == RegionIndexWidth'(watch_region_q))
      && (gathered_slot == watch_slot_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_decided_q  <= 1'b0;
      watch_gathered_q <= 1'b0;
    end else begin
      if (watch_decided) begin
        watch_decided_q <= 1'b1;
      end
      if (watch_gathered && (gathered_tag == watch_tag_q)) begin
        watch_gathered_q <= 1'b1;
      end
      if (watch_allocated) begin
        watch_decided_q  <= 1'b0;
        watch_gathered_q <= 1'b0;
      end
    end
  end

  // One hit per slot
  for (genvar region = 0; region < REGIONS; region++) begin : gen_region_check
    logic [RegionSlots-1:0] advance_legal;

    for (genvar index = 0; index < RegionSlots; index++) begin : gen_slot
      assign advance_legal[index] = (advance[region][index] == '0)
          || ((slot[region][index].state == SlotMatched)
              && (advance[region][index] <= slot[region][index].count));
    end

    allocate_only_free_a :
    assert property (@(posedge clk_i) !rst_ni || ((allocate[region] & ~free_after[region]) == '0));
    one_allocation_a :
    assert property (@(posedge clk_i) !rst_ni
        || ((allocate[region] & (allocate[region] - 1'b1)) == '0));
    advance_legal_a :
    assert property (@(posedge clk_i) !rst_ni || !crossing_i || (advance_legal == '1));
  end

  // Only a matched slot is gathered
  gather_matched_a :
  assert property (@(posedge clk_i) !rst_ni || !watch_gathered || (watch_state == SlotMatched));
  queue_room_a :
  assert property (@(posedge clk_i) !rst_ni || !u_ctrl.queue_push || u_ctrl.queue_in_ready);

  // One gather per slot and tag of its run, and none missed
`ifdef GATHER_TAGS
  gather_once_a :
  assert property (@(posedge clk_i) !rst_ni || !watch_gathered || (gathered_tag != watch_tag_q)
      || !watch_gathered_q);
  gather_decided_a :
  assert property (@(posedge clk_i) !rst_ni || !watch_gathered || (gathered_tag != watch_tag_q)
      || watch_decided_q);
  gather_none_missed_a :
  assert property (@(posedge clk_i) !rst_ni || !tag_done || (u_ctrl.stage_tag_q != watch_tag_q)
      || !watch_decided_q || watch_gathered_q);

  // Strengthening for induction
  // Each of these is proved along with the properties above. A slot's live
  // run is what is left of its tag run once its pending updates are taken off.
  localparam int unsigned SumWidth = CountWidth + 1;
  localparam logic [RegionIndexWidth-1:0] LiveRegions = RegionIndexWidth'(REGIONS);

  logic [CountWidth-1:0] outstanding;
  logic scanning;
  logic [REGIONS-1:0][RegionSlots-1:0] live;
  logic [REGIONS-1:0][RegionSlots-1:0] at_gather_tag;
  logic [REGIONS-1:0][RegionSlots-1:0][TagWidth-1:0] live_first;
  logic [REGIONS-1:0][RegionSlots-1:0][TagCountWidth-1:0] live_count;
  logic [REGIONS-1:0][RegionSlots-1:0][CoreRegions*RegionSlots-1:0] scan_bit;

  assign outstanding = u_ctrl.outstanding;
  assign scanning = (1'(u_ctrl.gather_state_q) == 1'b1);

  for (genvar region = 0; region < REGIONS; region++) begin : gen_live_region
    // Scan position of a region, the inverse of the core's scan order
    localparam logic [RegionIndexWidth-1:0] RegionBits = RegionIndexWidth'(region);
    localparam logic [RegionIndexWidth-1:0] Position = {
      RegionBits[3], RegionBits[1], RegionBits[2], RegionBits[0]
    };

    for (genvar index = 0; index < RegionSlots; index++) begin : gen_live_slot
      logic [TagCountWidth-1:0] pending;
      logic [SumWidth-1:0] run_end;
      logic selected;

      assign pending = u_ctrl.pending_q[region][index];
      assign live[region][index] = (slot[region][index].state == SlotMatched)
          && (pending < slot[region][index].count);
      assign live_first[region][index] = slot[region][index].first_tag + TagWidth'(pending);
      assign live_count[region][index] = slot[region][index].count - pending;
      assign at_gather_tag[region][index] = live[region][index]
          && (live_first[region][index] == u_ctrl.gather_tag_q);
      assign scan_bit[region][index] = (CoreRegions * RegionSlots)'(1)
          << (Position * RegionSlots + index);
      assign selected = u_ctrl.select_q && (u_ctrl.select_index_q == {Position[3:0],
          SlotIndexWidth'(index)});
      assign run_end = SumWidth'(TagWidth'(live_first[region][index] - u_ctrl.gather_tag_q))
          + SumWidth'(live_count[region][index]);

      run_length_a :
      assert property (@(posedge clk_i) !rst_ni || (slot[region][index].state != SlotMatched)
          || ((slot[region][index].count != '0)
              && (slot[region][index].count <= TagCountWidth'(WindowMax))));
      pending_legal_a :
      assert property (@(posedge clk_i) !rst_ni || (pending == '0)
          || ((slot[region][index].state == SlotMatched) && (pending <= slot[region][index].count)));
      snapshot_live_a :
      assert property (@(posedge clk_i) !rst_ni
          || ((u_ctrl.match_q & scan_bit[region][index]) == '0)
          || (scanning && at_gather_tag[region][index]));
      snapshot_complete_a :
      assert property (@(posedge clk_i) !rst_ni || !scanning || !at_gather_tag[region][index]
          || ((u_ctrl.match_q & scan_bit[region][index]) != '0) || selected);
      run_ahead_a :
      assert property (@(posedge clk_i) !rst_ni || !live[region][index]
          || (run_end <= (SumWidth'(outstanding) + SumWidth'(open_q))));
    end
  end

  // Regions left empty
  logic [CoreRegions*RegionSlots-1:0] live_bits;

  always_comb begin
    live_bits = '0;
    for (int region = 0; region < int'(REGIONS); region++) begin
      for (int index = 0; index < int'(RegionSlots); index++) begin
        live_bits |= scan_bit[region][index];
      end
    end
  end

  empty_no_snapshot_a :
  assert property (@(posedge clk_i) !rst_ni || ((u_ctrl.match_q & ~live_bits) == '0));

  for (genvar region = REGIONS; region < CoreRegions; region++) begin : gen_empty_check
    empty_no_pending_a :
    assert property (@(posedge clk_i) !rst_ni || (u_ctrl.pending_q[region] == '0));
  end

  // Read stage
  logic [TagCountWidth-1:0] selected_pending;

  assign selected_pending = u_ctrl.pending_q[gathered_region][gathered_slot];

  select_live_a :
  assert property (@(posedge clk_i) !rst_ni || !u_ctrl.select_q || (scanning
      && (gathered_region < LiveRegions)
      && (u_ctrl.selected_view.state == SlotMatched)
      && (selected_pending < u_ctrl.selected_view.count)
      && ((u_ctrl.selected_view.first_tag + TagWidth'(selected_pending)) == u_ctrl.stage_tag_q)
      && (u_ctrl.stage_tag_q == u_ctrl.gather_tag_q)
      && !u_ctrl.match_q[u_ctrl.select_index_q]));
  end_of_tag_idle_a :
  assert property (@(posedge clk_i) !rst_ni || !u_ctrl.end_of_tag_q || (!scanning
      && !u_ctrl.select_q && ((u_ctrl.stage_tag_q + 1'b1) == u_ctrl.gather_tag_q)));
  idle_no_select_a :
  assert property (@(posedge clk_i) !rst_ni || scanning || !u_ctrl.select_q);
  scan_outstanding_a :
  assert property (@(posedge clk_i) !rst_ni || !scanning || (outstanding != '0));

  // Tag counts of the core against the trigger side
  close_next_a :
  assert property (@(posedge clk_i) !rst_ni || (u_ctrl.close_next_q == close_next_q));
  gather_tag_a :
  assert property (@(posedge clk_i) !rst_ni
      || ((u_ctrl.gather_tag_q + TagWidth'(outstanding)) == close_next_q));
  held_split_a :
  assert property (@(posedge clk_i) !rst_ni
      || (SumWidth'(held_q) == (SumWidth'(open_q) + SumWidth'(outstanding)
          + SumWidth'(u_ctrl.end_of_tag_q))));
  held_range_a :
  assert property (@(posedge clk_i) !rst_ni || (held_q <= AllTags));

  // No resync here, so no tag is passed and the count never starts below zero
  outstanding_range_a :
  assert property (@(posedge clk_i) !rst_ni || (u_ctrl.outstanding <= SumWidth'(AllTags)));
  no_passed_tags_a :
  assert property (@(posedge clk_i) !rst_ni
      || ((u_ctrl.pass_left_q == '0) && !u_ctrl.stage_passed_q));

  // Core queue flags
  queue_full_flag_a :
  assert property (@(posedge clk_i) !rst_ni
      || (u_ctrl.u_queue.full_q == (u_ctrl.u_queue.count_q == 5'd16)));
  queue_valid_flag_a :
  assert property (@(posedge clk_i) !rst_ni
      || (u_ctrl.u_queue.out_valid_q == (u_ctrl.u_queue.count_q != '0)));
  queue_count_range_a :
  assert property (@(posedge clk_i) !rst_ni || (u_ctrl.u_queue.count_q <= 5'd16));

  // Watched slot
  logic watch_live;
  logic [TagWidth-1:0] watch_first;
  logic [TagCountWidth-1:0] watch_count;
  logic watch_in_run;

  always_comb begin
    watch_live  = 1'b0;
    watch_first = '0;
    watch_count = '0;
    for (int region = 0; region < int'(REGIONS); region++) begin
      if (watch_region_q == region) begin
        watch_live  = live[region][watch_slot_q];
        watch_first = live_first[region][watch_slot_q];
        watch_count = live_count[region][watch_slot_q];
      end
    end
  end

  assign watch_in_run = watch_live && (TagWidth'(watch_tag_q - watch_first) < TagWidth'(watch_count));

  watch_waiting_clear_a :
  assert property (@(posedge clk_i) !rst_ni || (watch_state != SlotWaiting)
      || (!watch_decided_q && !watch_gathered_q));
  watch_owed_a :
  assert property (@(posedge clk_i) !rst_ni || !watch_in_run
      || (watch_decided_q && !watch_gathered_q));
  watch_run_a :
  assert property (@(posedge clk_i) !rst_ni || !watch_decided_q || watch_gathered_q
      || watch_in_run);
  watch_gathered_decided_a :
  assert property (@(posedge clk_i) !rst_ni || !watch_gathered_q || watch_decided_q);
`endif

endmodule
