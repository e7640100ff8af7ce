// Formal harness of the gather: region buffers with the core's gather engine

`include "nd_assert.svh"

module formal_core_gather
  import nd_pkg::*;
#(
    parameter int unsigned REGIONS = 2
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       crossing_i,
    input logic                                       accept_i,
    input nd_bcast_t                                  bcast_i,
    input logic      [REGIONS-1:0][RegionPixels-1:0]  disc_i,
    input logic                                       out_ready_i,
    input logic      [ $clog2(REGIONS+1)-1:0]         watch_region_i,
    input logic      [    SlotIndexWidth-1:0]         watch_slot_i,
    input logic      [          TagWidth-1:0]         watch_tag_i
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
          .rst_ni        (rst_ni),
          .bcast_i       (bcast),
          .enable_i      (crossing_i),
          .disc_i        (disc_i[region]),
          .force_i       ('0),
          .cfg_write_i   ('0),
          .cfg_data_i    ('0),
          .cfg_o         (cfg),
          .slot_o        (slot[region]),
          .slot_advance_i(crossing_i ? advance[region] : '0),
          .drop_matched_i(1'b0),
          .stored_o      (stored),
          .lost_o        (lost),
          .hitor_o       (hitor)
      );

      assign state_next[region] = u_region.state_d;
      assign allocate[region] = u_region.allocate;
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
  // These need the history of a tag across its reuse, which PDR did not
  // close, so only the bounded task states them.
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
`endif

endmodule
