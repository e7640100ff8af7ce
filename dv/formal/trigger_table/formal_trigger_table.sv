// Formal harness of nd_trigger_table: tag allocation, occupancy and the L1IDs
// of rejections. The builder side (hand-overs, releases and marker takes)
// follows the table's own input rules, which are assumed here. A close comes
// once for every accepted trigger, and may find its entry already released.

`include "nd_assert.svh"

module formal_trigger_table
  import nd_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   cand_valid_i,
    input logic                   cand_self_i,
    input logic [ExtTagWidth-1:0] cand_ext_tag_i,
    input logic                   settling_i,
    input logic                   ecr_i,
    input logic                   close_set_i,
    input logic [   TagWidth-1:0] close_set_tag_i,
    input logic                   emit_i,
    input logic [   TagWidth-1:0] emit_tag_i,
    input logic                   release_i,
    input logic [   TagWidth-1:0] release_tag_i,
    input logic                   marker_take_i
);

  logic                                         accept;
  logic                                         rejected_full;
  logic                                         rejected_settling;
  logic           [NumTags-1:0][StampWidth-1:0] targets;
  logic           [NumTags-1:0]                 entry_valid;
  logic           [NumTags-1:0]                 tag_closed;
  nd_trig_entry_t [NumTags-1:0]                 entries;
  logic                                         marker_pending;
  nd_marker_t                                   marker;
  logic           [ TagWidth:0]                 occupancy;

  nd_trigger_table dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cand_valid_i       (cand_valid_i),
      .cand_self_i        (cand_self_i),
      .cand_ext_tag_i     (cand_ext_tag_i),
      .cand_bcid_i        ('0),
      .cand_target_i      ('0),
      .cand_window_start_i('0),
      .settling_i         (settling_i),
      .ecr_i              (ecr_i),
      .accept_o           (accept),
      .rejected_full_o    (rejected_full),
      .rejected_settling_o(rejected_settling),
      .targets_o          (targets),
      .close_set_i        (close_set_i),
      .close_set_tag_i    (close_set_tag_i),
      .entry_valid_o      (entry_valid),
      .tag_closed_o       (tag_closed),
      .entries_o          (entries),
      .emit_i             (emit_i),
      .emit_tag_i         (emit_tag_i),
      .release_i          (release_i),
      .release_tag_i      (release_tag_i),
      .marker_pending_o   (marker_pending),
      .marker_o           (marker),
      .marker_take_i      (marker_take_i),
      .occupancy_o        (occupancy)
  );

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  start_in_reset_m :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // Held entries, allocated in tag order, and triggers not yet closed
  logic [ NumTags-1:0] held_q;
  logic [ NumTags-1:0] emitted_q;
  logic [ NumTags-1:0] open_q;
  logic [TagWidth-1:0] next_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      emitted_q <= '0;
      open_q <= '0;
      next_tag_q <= '0;
    end else begin
      if (close_set_i) begin
        open_q[close_set_tag_i] <= 1'b0;
      end
      if (accept) begin
        held_q[next_tag_q] <= 1'b1;
        emitted_q[next_tag_q] <= 1'b0;
        open_q[next_tag_q] <= 1'b1;
        next_tag_q <= next_tag_q + 1'b1;
      end
      if (emit_i) begin
        emitted_q[emit_tag_i] <= 1'b1;
      end
      if (release_i) begin
        held_q[release_tag_i] <= 1'b0;
      end
    end
  end

  // One close for every accepted trigger
  close_open_m :
  assume property (@(posedge clk_i) !rst_ni || !close_set_i || open_q[close_set_tag_i]);

  // Builder side
  emit_held_m :
  assume property (@(posedge clk_i) !rst_ni || !emit_i
      || (entry_valid[emit_tag_i] && !emitted_q[emit_tag_i]));
  release_emitted_m :
  assume property (@(posedge clk_i) !rst_ni || !release_i
      || (entry_valid[release_tag_i] && emitted_q[release_tag_i]));
  take_pending_m :
  assume property (@(posedge clk_i) !rst_ni || !marker_take_i || marker_pending);

  // Properties
  accept_only_free_a :
  assert property (@(posedge clk_i) !rst_ni || !accept || !held_q[next_tag_q]);
  accept_only_closed_a :
  assert property (@(posedge clk_i) !rst_ni || !accept || !open_q[next_tag_q]);
  entries_in_order_a :
  assert property (@(posedge clk_i) !rst_ni || (entry_valid == held_q));
  full_only_when_held_a :
  assert property (@(posedge clk_i) !rst_ni || !rejected_full || held_q[next_tag_q]
      || open_q[next_tag_q]);
  accept_unless_full_a :
  assert property (@(posedge clk_i) !rst_ni || !cand_valid_i || settling_i
      || accept || rejected_full);
  next_tag_a :
  assert property (@(posedge clk_i) !rst_ni || (dut.next_tag_q == next_tag_q));
  open_tags_a :
  assert property (@(posedge clk_i) !rst_ni || (dut.open_q == open_q));
  closed_only_held_a :
  assert property (@(posedge clk_i) !rst_ni || ((tag_closed & ~held_q) == '0));
  closed_exactly_a :
  assert property (@(posedge clk_i) !rst_ni || (tag_closed == (held_q & ~open_q)));

  // Occupancy
  // A 32-bit population count against the table's counter did not close, so
  // we keep a counter for every node of a binary tree over the tags and prove
  // each node equal to the sum of its two children. Level 0 is held_q itself,
  // and the root is compared with the table's count.
  localparam int unsigned Levels = TagWidth;
  localparam int unsigned NodeWidth = TagWidth + 1;

  logic [NodeWidth-1:0] held_sum [Levels+1][NumTags];
  logic [NodeWidth-1:0] valid_sum[Levels+1][NumTags];

  for (genvar tag = 0; tag < NumTags; tag++) begin : gen_leaf
    assign held_sum[0][tag]  = NodeWidth'(held_q[tag]);
    assign valid_sum[0][tag] = NodeWidth'(entry_valid[tag]);
  end

  for (genvar level = 1; level <= Levels; level++) begin : gen_level
    for (genvar node = 0; node < NumTags; node++) begin : gen_node
      if (node < (NumTags >> level)) begin : gen_used
        logic accepted_here;
        logic released_here;
        logic [NodeWidth-1:0] count_q;

        assign accepted_here = accept && ((next_tag_q >> level) == TagWidth'(node));
        assign released_here = release_i && ((release_tag_i >> level) == TagWidth'(node));

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            count_q <= '0;
          end else begin
            count_q <= count_q + NodeWidth'(accepted_here) - NodeWidth'(released_here);
          end
        end

        assign held_sum[level][node]  = count_q;
        assign valid_sum[level][node] = valid_sum[level-1][2*node] + valid_sum[level-1][2*node+1];

        node_sum_a :
        assert property (@(posedge clk_i) !rst_ni
            || (count_q == (held_sum[level-1][2*node] + held_sum[level-1][2*node+1])));
      end else begin : gen_unused
        assign held_sum[level][node]  = '0;
        assign valid_sum[level][node] = '0;
      end
    end
  end

  occupancy_tracks_a :
  assert property (@(posedge clk_i) !rst_ni || (occupancy == held_sum[Levels][0]));
  occupancy_a :
  assert property (@(posedge clk_i) !rst_ni || (occupancy == valid_sum[Levels][0]));

  // L1IDs of rejections
  // Every trigger, accepted or rejected, takes the next L1ID, and an ECR makes
  // it 0, also for a trigger in the same cycle. A rejection joins the last
  // accepted entry while that entry is held and not handed over, not even in
  // this cycle, and otherwise the pending marker, where a take in the same
  // cycle starts a new run.
  logic [L1idWidth-1:0] l1id_q;
  logic [L1idWidth-1:0] l1id_now;
  logic [ TagWidth-1:0] last_tag_q;
  logic                 last_valid_q;
  logic                 rejected;
  logic                 joins_entry;
  logic [  NumTags-1:0] counted_q;
  logic [L1idWidth-1:0] first_reject_q[NumTags];
  logic                 run_q;
  logic [L1idWidth-1:0] run_first_q;

  assign l1id_now = ecr_i ? '0 : l1id_q;
  assign rejected = cand_valid_i && !accept;
  assign joins_entry = last_valid_q && held_q[last_tag_q] && !emitted_q[last_tag_q]
      && !(emit_i && (emit_tag_i == last_tag_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1id_q <= '0;
      last_tag_q <= '0;
      last_valid_q <= 1'b0;
      run_q <= 1'b0;
      run_first_q <= '0;
    end else begin
      if (cand_valid_i) begin
        l1id_q <= l1id_now + 1'b1;
      end else if (ecr_i) begin
        l1id_q <= '0;
      end
      if (accept) begin
        last_tag_q   <= next_tag_q;
        last_valid_q <= 1'b1;
      end
      if (rejected && !joins_entry) begin
        if (!run_q || marker_take_i) begin
          run_first_q <= l1id_now;
        end
        run_q <= 1'b1;
      end else if (marker_take_i) begin
        run_q <= 1'b0;
      end
    end
  end

  for (genvar tag = 0; tag < NumTags; tag++) begin : gen_reject
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counted_q[tag] <= 1'b0;
        first_reject_q[tag] <= '0;
      end else if (accept && (next_tag_q == TagWidth'(tag))) begin
        counted_q[tag] <= 1'b0;
        first_reject_q[tag] <= '0;
      end else if (rejected && joins_entry && (last_tag_q == TagWidth'(tag))
                   && !counted_q[tag]) begin
        counted_q[tag] <= 1'b1;
        first_reject_q[tag] <= l1id_now;
      end
    end

    reject_counted_a :
    assert property (@(posedge clk_i) !rst_ni
        || (counted_q[tag] == (entries[tag].reject_count != '0)));
    reject_l1id_a :
    assert property (@(posedge clk_i) !rst_ni || (entries[tag].reject_l1id == first_reject_q[tag]));
  end

  marker_pending_a :
  assert property (@(posedge clk_i) !rst_ni || (marker_pending == run_q));
  marker_first_l1id_a :
  assert property (@(posedge clk_i) !rst_ni || !run_q || (marker.first_l1id == run_first_q));

  // Strengthening for induction
  l1id_a :
  assert property (@(posedge clk_i) !rst_ni || (dut.l1id_q == l1id_q));
  last_tag_a :
  assert property (@(posedge clk_i) !rst_ni || ((dut.last_valid_q == last_valid_q)
      && (!last_valid_q || (dut.last_tag_q == last_tag_q))));
  emitted_a :
  assert property (@(posedge clk_i) !rst_ni || ((dut.emitted_q & held_q) == (emitted_q & held_q)));

endmodule
