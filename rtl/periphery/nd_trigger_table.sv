// Trigger table. One trigger a cycle is offered by the sequencer, takes the next
// L1ID and either the next round-robin tag or a rejection. A rejection is added
// to the last accepted entry while its event is still waiting for the encoder,
// and otherwise to the pending marker, so rejections always follow the event
// they came after. The entry keeps the L1ID of its first rejection, because an
// ECR can come between the event and that rejection. With every column
// disabled an event leaves before its tag closes, so a tag is taken again only
// once its entry is free and its last trigger has closed, and a close marks
// only an entry still held.

`include "nd_assert.svh"

module nd_trigger_table
  import nd_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               cand_valid_i,
    input  logic                                               cand_self_i,
    input  logic           [  ExtTagWidth-1:0]                 cand_ext_tag_i,
    input  logic           [    BcidWidth-1:0]                 cand_bcid_i,
    input  logic           [   StampWidth-1:0]                 cand_target_i,
    input  logic           [StampLowWidth-1:0]                 cand_window_start_i,
    input  logic                                               settling_i,
    input  logic                                               ecr_i,
    output logic                                               accept_o,
    output logic                                               rejected_full_o,
    output logic                                               rejected_settling_o,
    output logic           [      NumTags-1:0][StampWidth-1:0] targets_o,
    input  logic                                               close_set_i,
    input  logic           [     TagWidth-1:0]                 close_set_tag_i,
    output logic           [      NumTags-1:0]                 entry_valid_o,
    output logic           [      NumTags-1:0]                 tag_closed_o,
    output nd_trig_entry_t [      NumTags-1:0]                 entries_o,
    input  logic                                               emit_i,
    input  logic           [     TagWidth-1:0]                 emit_tag_i,
    input  logic                                               release_i,
    input  logic           [     TagWidth-1:0]                 release_tag_i,
    output logic                                               marker_pending_o,
    output nd_marker_t                                         marker_o,
    input  logic                                               marker_take_i,
    output logic           [       TagWidth:0]                 occupancy_o
);

  localparam logic [RejectCountWidth-1:0] RejectCountMax = '1;

  logic [NumTags-1:0] valid_q;
  logic [NumTags-1:0] emitted_q;
  logic [NumTags-1:0] closed_q;
  logic [NumTags-1:0] open_q;
  nd_trig_entry_t [NumTags-1:0] entries_q;
  logic [NumTags-1:0][StampWidth-1:0] targets_q;
  logic [TagWidth-1:0] next_tag_q;
  logic [TagWidth-1:0] last_tag_q;
  logic last_valid_q;
  logic [L1idWidth-1:0] l1id_q;
  logic [TagWidth:0] occupancy_q;
  logic marker_pending_q;
  nd_marker_t marker_q;

  // Decision
  logic [L1idWidth-1:0] l1id_now;
  logic reject;
  logic attach;
  logic next_busy;

  assign l1id_now = ecr_i ? '0 : l1id_q;
  assign rejected_settling_o = cand_valid_i && settling_i;
  assign next_busy = valid_q[next_tag_q] || open_q[next_tag_q];
  assign rejected_full_o = cand_valid_i && !settling_i && next_busy;
  assign accept_o = cand_valid_i && !settling_i && !next_busy;
  assign reject = rejected_settling_o || rejected_full_o;

  // A hand-over in the same cycle wins, so the rejection goes to the marker
  assign attach = last_valid_q && valid_q[last_tag_q] && !emitted_q[last_tag_q] &&
      !(emit_i && (emit_tag_i == last_tag_q));

  // Counters and pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1id_q <= '0;
      next_tag_q <= '0;
      last_tag_q <= '0;
      last_valid_q <= 1'b0;
      occupancy_q <= '0;
    end else begin
      if (cand_valid_i) begin
        l1id_q <= l1id_now + L1idWidth'(1);
      end else if (ecr_i) begin
        l1id_q <= '0;
      end
      if (accept_o) begin
        next_tag_q   <= next_tag_q + TagWidth'(1);
        last_tag_q   <= next_tag_q;
        last_valid_q <= 1'b1;
      end
      occupancy_q <= occupancy_q + (TagWidth + 1)'(accept_o) - (TagWidth + 1)'(release_i);
    end
  end

  // Entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      emitted_q <= '0;
      closed_q  <= '0;
      open_q    <= '0;
      entries_q <= '0;
      targets_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < NumTags; tag++) begin
        if (accept_o && (next_tag_q == TagWidth'(tag))) begin
          valid_q[tag] <= 1'b1;
          emitted_q[tag] <= 1'b0;
          closed_q[tag] <= 1'b0;
          open_q[tag] <= 1'b1;
          entries_q[tag].ext_tag <= cand_ext_tag_i;
          entries_q[tag].bcid <= cand_bcid_i;
          entries_q[tag].l1id <= l1id_now;
          entries_q[tag].self_trigger <= cand_self_i;
          entries_q[tag].reject_count <= '0;
          entries_q[tag].reject_l1id <= '0;
          entries_q[tag].window_start <= cand_window_start_i;
          targets_q[tag] <= cand_target_i;
        end else if (reject && attach && (last_tag_q == TagWidth'(tag)) &&
                     (entries_q[tag].reject_count != RejectCountMax)) begin
          entries_q[tag].reject_count <= entries_q[tag].reject_count + RejectCountWidth'(1);
          if (entries_q[tag].reject_count == '0) begin
            entries_q[tag].reject_l1id <= l1id_now;
          end
        end
        if (emit_i && (emit_tag_i == TagWidth'(tag))) begin
          emitted_q[tag] <= 1'b1;
        end
        if (close_set_i && (close_set_tag_i == TagWidth'(tag))) begin
          open_q[tag]   <= 1'b0;
          closed_q[tag] <= valid_q[tag];
        end
        if (release_i && (release_tag_i == TagWidth'(tag))) begin
          valid_q[tag]  <= 1'b0;
          closed_q[tag] <= 1'b0;
        end
      end
    end
  end

  // Pending marker
  // A take in the same cycle as a rejection hands over the old marker, and the
  // rejection starts the next one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_pending_q <= 1'b0;
      marker_q <= '0;
    end else if (reject && !attach) begin
      if (marker_pending_q && !marker_take_i) begin
        if (marker_q.count != RejectCountMax) begin
          marker_q.count <= marker_q.count + RejectCountWidth'(1);
        end
      end else begin
        marker_pending_q <= 1'b1;
        marker_q.first_l1id <= l1id_now;
        marker_q.count <= RejectCountWidth'(1);
      end
    end else if (marker_take_i) begin
      marker_pending_q <= 1'b0;
    end
  end

  assign entry_valid_o = valid_q;
  assign tag_closed_o = closed_q;
  assign entries_o = entries_q;
  assign targets_o = targets_q;
  assign marker_pending_o = marker_pending_q;
  assign marker_o = marker_q;
  assign occupancy_o = occupancy_q;

  // Assertions
  logic [TagWidth:0] valid_count;
  assign valid_count = ($bits(valid_count))'($countones(valid_q));

  `ND_ASSERT(occupancy_matches_a, occupancy_q == valid_count, clk_i, rst_ni)
  `ND_ASSERT(tags_consecutive_a,
             accept_o && last_valid_q |-> next_tag_q == last_tag_q + TagWidth'(1), clk_i, rst_ni)
  `ND_ASSERT(allocate_only_free_a, accept_o |-> !valid_q[next_tag_q], clk_i, rst_ni)
  // A close may find its entry already released, but never a later trigger's
  `ND_ASSERT(close_only_open_a, close_set_i |-> open_q[close_set_tag_i], clk_i, rst_ni)
  `ND_ASSERT(close_held_once_a,
             close_set_i && valid_q[close_set_tag_i] |-> !closed_q[close_set_tag_i], clk_i, rst_ni)
  `ND_ASSERT(closed_only_held_a, (closed_q & ~valid_q) == '0, clk_i, rst_ni)
  // The builder may hand a header over before its tag closes
  `ND_ASSERT(emit_only_held_a, emit_i |-> valid_q[emit_tag_i] && !emitted_q[emit_tag_i], clk_i,
             rst_ni)
  `ND_ASSERT(release_only_emitted_a,
             release_i |-> valid_q[release_tag_i] && emitted_q[release_tag_i], clk_i, rst_ni)
  `ND_ASSERT(take_only_pending_a, marker_take_i |-> marker_pending_q, clk_i, rst_ni)
  `ND_ASSERT_KNOWN(decision_known_a, {cand_valid_i, accept_o, reject}, clk_i, rst_ni)
  `ND_COVER(rejection_attached_c, reject && attach, clk_i, rst_ni)
  `ND_COVER(
      rejection_after_ecr_c,
      reject && attach && (entries_q[last_tag_q].reject_count == '0) && (l1id_now != entries_q[last_tag_q].l1id + L1idWidth'(1)),
      clk_i, rst_ni)
  `ND_COVER(rejection_meets_emit_c, reject && emit_i && (emit_tag_i == last_tag_q), clk_i, rst_ni)
  `ND_COVER(close_after_release_c, close_set_i && !valid_q[close_set_tag_i], clk_i, rst_ni)
  `ND_COVER(full_by_open_tag_c, rejected_full_o && !valid_q[next_tag_q], clk_i, rst_ni)
  `ND_COVER(rejection_meets_take_c, reject && !attach && marker_take_i, clk_i, rst_ni)

endmodule
