// One core column: CORE_ROWS cores and the foot of the column link.
// The cores are split into groups of HopCores, one register hop apart. The
// crossing strobe, broadcast word, column enable and reset release climb the
// column one group a cycle and are padded at each group, so every core sees
// them ColumnHops cycles after the foot. The crossing sums run the other way,
// from the top group to the bottom one cycle per group. Records and tokens pass
// from core to core and then, against credits, into the foot register, which
// drives the column link to the buffer beside the event builder. A resync
// sends a flush marker down the link in place of an item.

`include "nd_assert.svh"

module nd_column
  import nd_pkg::*;
#(
    parameter int unsigned CORE_ROWS = 48,
    localparam int unsigned CorePixels = CoreSize * CoreSize,
    localparam int unsigned CountWidth = $clog2(CorePixels + 1),
    localparam int unsigned SumWidth = $clog2(CORE_ROWS * CorePixels + 1),
    localparam int unsigned DropSumWidth = $clog2(CORE_ROWS * CoreDropMax + 1),
    localparam int unsigned ReadDropWidth = $clog2(CORE_ROWS * CoreReadDropMax + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic crossing_stb_i,
    input nd_bcast_t bcast_i,
    input logic column_enable_i,
    input logic [CoreColWidth-1:0] core_col_i,
    input logic [CORE_ROWS-1:0][CorePixels-1:0] disc_i,
    output logic [CORE_ROWS-1:0][CorePixels-1:0][TrimWidth-1:0] trim_o,
    output logic [CORE_ROWS-1:0][CorePixels-1:0] inject_o,
    output logic link_valid_o,
    output nd_chain_item_t link_item_o,
    input logic link_credit_i,
    output logic sum_valid_o,
    output logic [StampWidth-1:0] sum_stamp_o,
    output logic sum_hitor_o,
    output logic [SumWidth-1:0] sum_stored_o,
    output logic [SumWidth-1:0] sum_lost_o,
    output logic [DropSumWidth-1:0] sum_hits_dropped_o,
    output logic [ReadDropWidth-1:0] sum_dropped_o
);

  localparam int unsigned GroupCores = HopCores;
  localparam int unsigned Groups = (CORE_ROWS + GroupCores - 1) / GroupCores;
  localparam int unsigned BottomGroup = Groups - 1;
  localparam int unsigned CreditWidth = EocCountWidth;
  localparam logic [CreditWidth-1:0] FullCredits = CreditWidth'(EocDepth);

  // The sum of group g is taken in the (g+1)-th cycle after the crossing edge,
  // while the core outputs still hold that crossing's counts.
  if ((Groups > CyclesPerCrossing - 1) || (Groups > ColumnGroupsMax)) begin : gen_groups_check
    $error("nd_column: too many groups for the crossing sums");
  end

  // Broadcast and reset up the column
  // Hop h counts from the foot, and the group h hops up pads the rest of
  // ColumnHops where it is placed. The reset release climbs the same hops as
  // data, and every core and the foot take it through a last register of
  // their own. Every release register is cleared by rst_ni. Only the first hop,
  // the two release pipes that start at the foot and the release carried in
  // the bottom group's feed pad take a high input when rst_ni rises, so only
  // their clears are timed within one cycle.
  typedef struct packed {
    logic stb;
    logic enable;
    nd_bcast_t word;
  } feed_t;

  feed_t [Groups-1:0] hop_feed;
  logic [Groups-1:0] hop_release;
  feed_t [Groups-1:0] group_feed;
  logic [Groups-1:0] group_rst_n;
  logic [CORE_ROWS-1:0] core_rst_n;
  logic foot_rst_n;

  assign hop_feed[0] = '{stb: crossing_stb_i, enable: column_enable_i, word: bcast_i};
  assign hop_release[0] = rst_ni;

  for (genvar hop = 1; hop < Groups; hop++) begin : gen_hop
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hop_release[hop] <= 1'b0;
      end else begin
        hop_release[hop] <= hop_release[hop-1];
      end
    end

    always_ff @(posedge clk_i or negedge hop_release[hop]) begin
      if (!hop_release[hop]) begin
        hop_feed[hop] <= '0;
      end else begin
        hop_feed[hop] <= hop_feed[hop-1];
      end
    end
  end

  for (genvar group = 0; group < Groups; group++) begin : gen_group_feed
    localparam int unsigned Hop = BottomGroup - group;
    localparam int unsigned FirstRow = group * GroupCores;
    localparam int unsigned Cores =
        (FirstRow + GroupCores > CORE_ROWS) ? CORE_ROWS - FirstRow : GroupCores;

    nd_pipe #(
        .WIDTH        ($bits(feed_t)),
        .DEPTH        (ColumnHops - Hop),
        .CARRY_RELEASE(1'b1)
    ) u_feed_pad (
        .clk_i (clk_i),
        .rst_ni(hop_release[Hop]),
        .d_i   (hop_feed[Hop]),
        .q_o   (group_feed[group])
    );

    nd_release_pipe #(
        .DEPTH(ColumnHops - Hop),
        .ROOT (Hop == 0)
    ) u_release_pad (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .release_i(hop_release[Hop]),
        .rst_no   (group_rst_n[group])
    );

    nd_release_pipe #(
        .DEPTH (1),
        .COPIES(Cores)
    ) u_core_release (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .release_i(group_rst_n[group]),
        .rst_no   (core_rst_n[FirstRow+:Cores])
    );
  end

  // The foot logic leaves reset with the cores
  nd_release_pipe #(
      .DEPTH(ColumnHops + 1),
      .ROOT (1'b1)
  ) u_foot_release (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .release_i(rst_ni),
      .rst_no   (foot_rst_n)
  );

  // Cores
  logic [CORE_ROWS:0] chain_valid;
  logic [CORE_ROWS:0] chain_ready;
  nd_chain_item_t [CORE_ROWS:0] chain_item;
  logic [CORE_ROWS-1:0] core_hitor;
  logic [CORE_ROWS-1:0][CountWidth-1:0] core_stored;
  logic [CORE_ROWS-1:0][CountWidth-1:0] core_lost;
  logic [CORE_ROWS-1:0][CoreDropParts-1:0][CoreDropCountWidth-1:0] core_hits_dropped;
  logic [CORE_ROWS-1:0][CoreReadDropWidth-1:0] core_drop;

  assign chain_valid[0] = 1'b0;
  assign chain_item[0]  = '0;

  for (genvar row = 0; row < CORE_ROWS; row++) begin : gen_core
    localparam int unsigned Group = row / GroupCores;

    nd_core u_core (
        .clk_i          (clk_i),
        .rst_ni         (core_rst_n[row]),
        .crossing_stb_i (group_feed[Group].stb),
        .bcast_i        (group_feed[Group].word),
        .core_row_i     (CoreRowWidth'(row)),
        .core_col_i     (core_col_i),
        .is_top_i       (row == 0),
        .column_enable_i(group_feed[Group].enable),
        .disc_i         (disc_i[row]),
        .trim_o         (trim_o[row]),
        .inject_o       (inject_o[row]),
        .in_valid_i     (chain_valid[row]),
        .in_ready_o     (chain_ready[row]),
        .in_item_i      (chain_item[row]),
        .out_valid_o    (chain_valid[row+1]),
        .out_ready_i    (chain_ready[row+1]),
        .out_item_o     (chain_item[row+1]),
        .hitor_o        (core_hitor[row]),
        .stored_o       (core_stored[row]),
        .lost_o         (core_lost[row]),
        .dropped_o      (core_hits_dropped[row]),
        .read_dropped_o (core_drop[row])
    );
  end

  // The top core has nothing above it
  logic unused_top_ready;
  assign unused_top_ready = chain_ready[0];

  // Column foot
  logic flush;
  logic send;
  logic [CreditWidth-1:0] credits_d, credits_q;
  logic link_valid_d, link_valid_q;
  nd_chain_item_t link_item_d, link_item_q;

  // Resync at the foot
  // The foot keeps whether the arriving word resyncs this column and flushes
  // at the next crossing edge, when the cores apply that word.
  logic foot_stb;
  logic resync_next_q;

  assign foot_stb = group_feed[BottomGroup].stb;

  always_ff @(posedge clk_i or negedge foot_rst_n) begin
    if (!foot_rst_n) begin
      resync_next_q <= 1'b0;
    end else if (foot_stb) begin
      resync_next_q <= (group_feed[BottomGroup].word.op.op == BcastResync) &&
          (group_feed[BottomGroup].word.op.column == core_col_i);
    end
  end

  assign flush = foot_stb && resync_next_q;

  // The bottom core keeps its item at the flush edge, so the cores drop and
  // count it together with the rest of their chain stages.
  assign chain_ready[CORE_ROWS] = (credits_q != '0) && !flush;
  assign send = chain_valid[CORE_ROWS] && chain_ready[CORE_ROWS];

  // Items and the flush marker
  // The marker takes no credit, because the far buffer never stores it, and
  // the credits of the stale items ahead of it come back one by one after it
  // arrives.
  always_comb begin
    credits_d = credits_q - CreditWidth'(send) + CreditWidth'(link_credit_i);
    link_valid_d = send || flush;
    link_item_d = link_item_q;
    if (flush) begin
      link_item_d = '0;
      link_item_d.kind = ItemFlush;
    end else if (send) begin
      link_item_d = chain_item[CORE_ROWS];
    end
  end

  always_ff @(posedge clk_i or negedge foot_rst_n) begin
    if (!foot_rst_n) begin
      credits_q <= FullCredits;
      link_valid_q <= 1'b0;
      link_item_q <= '0;
    end else begin
      credits_q <= credits_d;
      link_valid_q <= link_valid_d;
      link_item_q <= link_item_d;
    end
  end

  assign link_valid_o = link_valid_q;
  assign link_item_o  = link_item_q;

  // Crossing sums
  // The stamp of the word applied at the crossing edge is captured with the
  // edge and starts down the column with the first stage one cycle later. That
  // word arrived one crossing earlier, so the top group keeps its stamp until
  // then. Dropped reads travel as a count, because a resync drops the
  // readbacks of every core at once.
  logic top_stb;
  logic sum_start_q;
  logic [StampWidth-1:0] stamp_next_q;
  logic [StampWidth-1:0] crossing_stamp_q;
  logic [Groups-1:0] stage_valid_q;
  logic [Groups-1:0][StampWidth-1:0] stage_stamp_q;
  logic [Groups-1:0] stage_hitor_q;
  logic [Groups-1:0][SumWidth-1:0] stage_stored_q;
  logic [Groups-1:0][SumWidth-1:0] stage_lost_q;
  logic [Groups-1:0][DropSumWidth-1:0] stage_hits_dropped_q;
  logic [Groups-1:0][ReadDropWidth-1:0] stage_drop_q;

  assign top_stb = group_feed[0].stb;

  always_ff @(posedge clk_i or negedge group_rst_n[0]) begin
    if (!group_rst_n[0]) begin
      sum_start_q <= 1'b0;
      stamp_next_q <= '0;
      crossing_stamp_q <= '0;
    end else begin
      sum_start_q <= top_stb;
      if (top_stb) begin
        stamp_next_q <= group_feed[0].word.stamp;
        crossing_stamp_q <= stamp_next_q;
      end
    end
  end

  for (genvar group = 0; group < Groups; group++) begin : gen_sum_stage
    localparam int unsigned FirstRow = group * GroupCores;
    localparam int unsigned LastRow =
        (FirstRow + GroupCores > CORE_ROWS) ? CORE_ROWS - 1 : FirstRow + GroupCores - 1;

    logic enable;
    logic [StampWidth-1:0] stamp_in;
    logic hitor_in;
    logic [SumWidth-1:0] stored_in;
    logic [SumWidth-1:0] lost_in;
    logic [DropSumWidth-1:0] hits_dropped_in;
    logic [ReadDropWidth-1:0] drop_in;
    logic hitor_group;
    logic [SumWidth-1:0] stored_group;
    logic [SumWidth-1:0] lost_group;
    logic [DropSumWidth-1:0] hits_dropped_group;
    logic [ReadDropWidth-1:0] drop_group;

    if (group == 0) begin : gen_first
      assign enable = sum_start_q;
      assign stamp_in = crossing_stamp_q;
      assign hitor_in = 1'b0;
      assign stored_in = '0;
      assign lost_in = '0;
      assign hits_dropped_in = '0;
      assign drop_in = '0;
    end else begin : gen_next
      assign enable = stage_valid_q[group-1];
      assign stamp_in = stage_stamp_q[group-1];
      assign hitor_in = stage_hitor_q[group-1];
      assign stored_in = stage_stored_q[group-1];
      assign lost_in = stage_lost_q[group-1];
      assign hits_dropped_in = stage_hits_dropped_q[group-1];
      assign drop_in = stage_drop_q[group-1];
    end

    always_comb begin
      hitor_group = hitor_in;
      stored_group = stored_in;
      lost_group = lost_in;
      hits_dropped_group = hits_dropped_in;
      drop_group = drop_in;
      for (int unsigned row = FirstRow; row <= LastRow; row++) begin
        hitor_group |= core_hitor[row];
        stored_group += SumWidth'(core_stored[row]);
        lost_group += SumWidth'(core_lost[row]);
        for (int part = 0; part < CoreDropParts; part++) begin
          hits_dropped_group += DropSumWidth'(core_hits_dropped[row][part]);
        end
        drop_group += ReadDropWidth'(core_drop[row]);
      end
    end

    always_ff @(posedge clk_i or negedge group_rst_n[group]) begin
      if (!group_rst_n[group]) begin
        stage_valid_q[group] <= 1'b0;
        stage_stamp_q[group] <= '0;
        stage_hitor_q[group] <= 1'b0;
        stage_stored_q[group] <= '0;
        stage_lost_q[group] <= '0;
        stage_hits_dropped_q[group] <= '0;
        stage_drop_q[group] <= '0;
      end else begin
        stage_valid_q[group] <= enable;
        if (enable) begin
          stage_stamp_q[group] <= stamp_in;
          stage_hitor_q[group] <= hitor_group;
          stage_stored_q[group] <= stored_group;
          stage_lost_q[group] <= lost_group;
          stage_hits_dropped_q[group] <= hits_dropped_group;
          stage_drop_q[group] <= drop_group;
        end
      end
    end
  end

  // A shorter column pads its sums to the full-size depth
  typedef struct packed {
    logic valid;
    logic [StampWidth-1:0] stamp;
    logic hitor;
    logic [SumWidth-1:0] stored;
    logic [SumWidth-1:0] lost;
    logic [DropSumWidth-1:0] hits_dropped;
    logic [ReadDropWidth-1:0] dropped;
  } sum_t;

  sum_t column_sum;
  sum_t padded_sum;

  assign column_sum = '{
          valid: stage_valid_q[BottomGroup],
          stamp: stage_stamp_q[BottomGroup],
          hitor: stage_hitor_q[BottomGroup],
          stored: stage_stored_q[BottomGroup],
          lost: stage_lost_q[BottomGroup],
          hits_dropped: stage_hits_dropped_q[BottomGroup],
          dropped: stage_drop_q[BottomGroup]
      };

  nd_pipe #(
      .WIDTH($bits(sum_t)),
      .DEPTH(SumColumnStages - Groups)
  ) u_sum_pad (
      .clk_i (clk_i),
      .rst_ni(foot_rst_n),
      .d_i   (column_sum),
      .q_o   (padded_sum)
  );

  assign sum_valid_o = padded_sum.valid;
  assign sum_stamp_o = padded_sum.stamp;
  assign sum_hitor_o = padded_sum.hitor;
  assign sum_stored_o = padded_sum.stored;
  assign sum_lost_o = padded_sum.lost;
  assign sum_hits_dropped_o = padded_sum.hits_dropped;
  assign sum_dropped_o = padded_sum.dropped;

  // Assertions
  // The foot's checks wait for rst_ni as well, because the foot release can
  // start high before the first reset has reached it.
  logic foot_checked;
  logic [Groups-1:0] group_stb;

  assign foot_checked = rst_ni && foot_rst_n;

  for (genvar group = 0; group < Groups; group++) begin : gen_group_stb
    assign group_stb[group] = group_feed[group].stb;
  end

  // A disabled core flushes its stage between crossing edges, so the bottom
  // item may vanish while the foot holds it back. The checker keeps the
  // enable that the bottom cores took at their last edge.
`ifndef SYNTHESIS
  logic bottom_enabled_q;

  always_ff @(posedge clk_i or negedge foot_rst_n) begin
    if (!foot_rst_n) begin
      bottom_enabled_q <= 1'b0;
    end else if (foot_stb) begin
      bottom_enabled_q <= group_feed[BottomGroup].enable;
    end
  end

  `ND_ASSERT(
      bottom_handshake_a,
      (chain_valid[CORE_ROWS] && !chain_ready[CORE_ROWS] && !flush && bottom_enabled_q) |=> (chain_valid[CORE_ROWS] && $stable
      (chain_item[CORE_ROWS])), clk_i, foot_checked)
`endif

  `ND_ASSERT(credits_in_range_a, credits_q <= FullCredits, clk_i, foot_checked)
  `ND_ASSERT(no_send_without_credit_a, send |-> (credits_q != '0), clk_i, foot_checked)
  `ND_ASSERT(credit_not_overfilled_a, !(link_credit_i && !send && (credits_q == FullCredits)),
             clk_i, foot_checked)
  `ND_ASSERT(no_send_at_flush_a, flush |-> !send, clk_i, foot_checked)
  `ND_ASSERT(no_flush_kind_in_chain_a,
             chain_valid[CORE_ROWS] |-> (chain_item[CORE_ROWS].kind != ItemFlush), clk_i,
             foot_checked)
  `ND_ASSERT(group_strobes_equal_a, (group_stb == '0) || (group_stb == '1), clk_i, foot_checked)
  `ND_ASSERT(group_resets_equal_a, (group_rst_n == '0) || (group_rst_n == '1), clk_i, rst_ni)
  `ND_ASSERT(foot_leaves_reset_with_cores_a, core_rst_n == {CORE_ROWS{foot_rst_n}}, clk_i, rst_ni)
  `ND_ASSERT_KNOWN(inputs_known_a, {crossing_stb_i, column_enable_i, link_credit_i}, clk_i,
                   foot_checked)
  `ND_COVER(out_of_credits_c, chain_valid[CORE_ROWS] && (credits_q == '0), clk_i, foot_checked)
  `ND_COVER(flush_with_credits_out_c, flush && (credits_q != FullCredits), clk_i, foot_checked)

endmodule
