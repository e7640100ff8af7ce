// Slot ownership checks of a core, bound into every nd_core

`include "nd_assert.svh"

module nd_gather_check
  import nd_pkg::*;
(
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic                                                  core_edge_i,
    input nd_slot_view_t [     CoreRegions-1:0][RegionSlots-1:0] slot_i,
    input logic                                                  record_i,
    input logic                                                  passed_i,
    input logic                                                  end_of_tag_i,
    input logic          [RegionIndexWidth-1:0]                  region_i,
    input logic          [  SlotIndexWidth-1:0]                  slot_index_i,
    input logic          [        TagWidth-1:0]                  tag_i,
    input logic                                                  decide_i,
    input logic          [        TagWidth-1:0]                  decide_first_i,
    input logic          [   TagCountWidth-1:0]                  decide_count_i,
    input logic                                                  close_i,
    input logic          [        TagWidth-1:0]                  close_tag_i
);

  localparam int unsigned CountWidth = TagCountWidth;

  // Run each occupant was decided with, and how many of its tags were gathered
  // or passed. A tag before a resync's restart tag is passed: the slot is
  // advanced without a record.
  // Sampled on the free-running clock. The slot view changes only at region
  // edges, and a record or end-of-tag entry counts only at an edge of the
  // gated core clock.
  nd_slot_state_e [CoreRegions-1:0][RegionSlots-1:0] state_q;
  logic [CoreRegions-1:0][RegionSlots-1:0][TagWidth-1:0] first_q;
  logic [CoreRegions-1:0][RegionSlots-1:0][CountWidth-1:0] count_q;
  logic [CoreRegions-1:0][RegionSlots-1:0][CountWidth-1:0] gathered_q;

  logic record;
  logic taken;
  logic end_of_tag;
  nd_slot_view_t view;
  logic [TagWidth-1:0] expected_tag;
  logic gather_in_run;
  logic [CoreRegions-1:0][RegionSlots-1:0] missed;
  logic [CoreRegions-1:0][RegionSlots-1:0][WindowMax-1:0] outlived;
  logic [CoreRegions-1:0][RegionSlots-1:0][WindowMax-1:0] reused_q;

  assign record = core_edge_i && record_i;
  assign taken = record || (core_edge_i && passed_i);
  assign end_of_tag = core_edge_i && end_of_tag_i;
  assign view = slot_i[region_i][slot_index_i];
  assign expected_tag = first_q[region_i][slot_index_i] + TagWidth'(gathered_q[region_i][slot_index_i]);
  assign gather_in_run = (view.state == SlotMatched) && (state_q[region_i][slot_index_i] == SlotMatched)
      && (gathered_q[region_i][slot_index_i] < count_q[region_i][slot_index_i])
      && (tag_i == expected_tag);

  // A matched occupant whose run holds the tag just finished and was not
  // gathered for it
  always_comb begin
    for (int region = 0; region < CoreRegions; region++) begin
      for (int slot = 0; slot < RegionSlots; slot++) begin
        logic [TagWidth-1:0] offset;
        offset = tag_i - first_q[region][slot];
        missed[region][slot] = (state_q[region][slot] == SlotMatched)
            && (slot_i[region][slot].state == SlotMatched)
            && (CountWidth'(offset) < count_q[region][slot]) && (offset < TagWidth'(WindowMax))
            && (gathered_q[region][slot] <= CountWidth'(offset));
      end
    end
  end

  // Tags closed and not named by a decision since. A decision that names such
  // a tag is for a new trigger that reuses it.
  logic [NumTags-1:0] closed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q <= '0;
    end else begin
      if (decide_i) begin
        for (int offset = 0; offset < WindowMax; offset++) begin
          if (TagCountWidth'(offset) < decide_count_i) begin
            closed_q[decide_first_i+TagWidth'(offset)] <= 1'b0;
          end
        end
      end
      if (close_i) begin
        closed_q[close_tag_i] <= 1'b1;
      end
    end
  end

  // Tags of a matched occupant's run that a new trigger reused while the
  // occupant still owed them. Such an occupant may wait for a resync, which
  // drops it, but it must never be gathered or passed for the new trigger.
  always_comb begin
    for (int region = 0; region < CoreRegions; region++) begin
      for (int slot = 0; slot < RegionSlots; slot++) begin
        outlived[region][slot] = '0;
        for (int offset = 0; offset < WindowMax; offset++) begin
          logic [TagWidth-1:0] owed_tag;
          logic [TagWidth-1:0] named;
          owed_tag = first_q[region][slot] + TagWidth'(offset);
          named = owed_tag - decide_first_i;
          if ((state_q[region][slot] == SlotMatched) && (slot_i[region][slot].state == SlotMatched)
              && (CountWidth'(offset) >= gathered_q[region][slot])
              && (CountWidth'(offset) < count_q[region][slot])
              && (CountWidth'(named) < decide_count_i) && (named < TagWidth'(WindowMax))
              && closed_q[owed_tag]) begin
            outlived[region][slot][offset] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      first_q <= '0;
      count_q <= '0;
      gathered_q <= '0;
      reused_q <= '0;
    end else begin
      if (taken) begin
        gathered_q[region_i][slot_index_i] <= gathered_q[region_i][slot_index_i] + 1'b1;
      end
      if (decide_i) begin
        reused_q <= reused_q | outlived;
      end
      for (int region = 0; region < CoreRegions; region++) begin
        for (int slot = 0; slot < RegionSlots; slot++) begin
          state_q[region][slot] <= slot_i[region][slot].state;
          if ((slot_i[region][slot].state == SlotMatched) && (state_q[region][slot] != SlotMatched)) begin
            first_q[region][slot] <= slot_i[region][slot].first_tag;
            count_q[region][slot] <= slot_i[region][slot].count;
            gathered_q[region][slot] <= '0;
            reused_q[region][slot] <= '0;
          end
        end
      end
    end
  end

  `ND_ASSERT(gather_matched_in_run_a, taken |-> gather_in_run, clk_i, rst_ni)
  `ND_ASSERT(gather_none_missed_a, end_of_tag |-> (missed == '0), clk_i, rst_ni)
  `ND_ASSERT(slot_not_taken_for_reused_tag_a,
             taken |-> !reused_q[region_i][slot_index_i][gathered_q[region_i][slot_index_i]],
             clk_i, rst_ni)
  `ND_COVER(gather_second_tag_c, record && (gathered_q[region_i][slot_index_i] != '0), clk_i,
            rst_ni)

endmodule
