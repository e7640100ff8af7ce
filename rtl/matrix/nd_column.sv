// One core column: CORE_ROWS cores, the bottom link and the end-of-column buffer.
// The cores are split into groups of GroupCores. Each group has its own copy of
// the crossing strobe, broadcast word and column enable, one cycle behind the
// inputs, and its own stage of the crossing sums, which run from the top group
// to the bottom one cycle per group. Records and tokens pass from core to core
// and then, one register later, into the end-of-column buffer against credits.
// A resync flushes the buffer and the link, and we count the pixel hits of the
// records they held, with the one leaving the bottom core in that cycle.

`include "nd_assert.svh"

module nd_column
  import nd_pkg::*;
#(
    parameter int unsigned CORE_ROWS = 48,
    localparam int unsigned CorePixels = CoreSize * CoreSize,
    localparam int unsigned CountWidth = $clog2(CorePixels + 1),
    localparam int unsigned SumWidth = $clog2(CORE_ROWS * CorePixels + 1),
    localparam int unsigned DropSumWidth = $clog2(CORE_ROWS * CoreDropMax + 1)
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
    output logic eoc_valid_o,
    output nd_chain_item_t eoc_item_o,
    input logic eoc_pop_i,
    output logic readback_valid_o,
    output nd_chain_item_t readback_item_o,
    input logic readback_ready_i,
    output logic sum_valid_o,
    output logic [StampWidth-1:0] sum_stamp_o,
    output logic sum_hitor_o,
    output logic [SumWidth-1:0] sum_stored_o,
    output logic [SumWidth-1:0] sum_lost_o,
    output logic [DropSumWidth-1:0] sum_hits_dropped_o,
    output logic sum_dropped_o,
    output logic [EocDropCountWidth-1:0] eoc_hits_dropped_o
);

  localparam int unsigned GroupCores = 6;
  localparam int unsigned Groups = (CORE_ROWS + GroupCores - 1) / GroupCores;
  localparam int unsigned CreditWidth = $clog2(EocDepth + 1);
  localparam logic [CreditWidth-1:0] FullCredits = CreditWidth'(EocDepth);

  // The sum of group g is taken in the (g+1)-th cycle after the crossing edge,
  // while the core outputs still hold that crossing's counts.
  if (Groups > CyclesPerCrossing - 1) begin : gen_groups_check
    $error("nd_column: too many groups for the crossing sums");
  end

  // Group copies of the broadcast
  logic [Groups-1:0] group_stb_q;
  nd_bcast_t [Groups-1:0] group_bcast_q;
  logic [Groups-1:0] group_enable_q;

  for (genvar group = 0; group < Groups; group++) begin : gen_group_bcast
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        group_stb_q[group] <= 1'b0;
        group_bcast_q[group] <= '0;
        group_enable_q[group] <= 1'b0;
      end else begin
        group_stb_q[group] <= crossing_stb_i;
        group_bcast_q[group] <= bcast_i;
        group_enable_q[group] <= column_enable_i;
      end
    end
  end

  // Cores
  logic [CORE_ROWS:0] chain_valid;
  logic [CORE_ROWS:0] chain_ready;
  nd_chain_item_t [CORE_ROWS:0] chain_item;
  logic [CORE_ROWS-1:0] core_hitor;
  logic [CORE_ROWS-1:0][CountWidth-1:0] core_stored;
  logic [CORE_ROWS-1:0][CountWidth-1:0] core_lost;
  logic [CORE_ROWS-1:0][CoreDropCountWidth-1:0] core_hits_dropped;
  logic [CORE_ROWS-1:0] core_drop;

  assign chain_valid[0] = 1'b0;
  assign chain_item[0]  = '0;

  for (genvar row = 0; row < CORE_ROWS; row++) begin : gen_core
    localparam int unsigned Group = row / GroupCores;

    nd_core u_core (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .crossing_stb_i (group_stb_q[Group]),
        .bcast_i        (group_bcast_q[Group]),
        .core_row_i     (CoreRowWidth'(row)),
        .core_col_i     (core_col_i),
        .is_top_i       (row == 0),
        .column_enable_i(group_enable_q[Group]),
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

  // Bottom link
  logic flush;
  logic send;
  logic credit_return;
  logic [CreditWidth-1:0] credits_d, credits_q;
  logic link_valid_d, link_valid_q;
  nd_chain_item_t link_item_q;
  logic [CreditWidth-1:0] eoc_held;
  logic [EocDropCountWidth-1:0] buffer_hits_dropped;

  assign flush = group_stb_q[Groups-1] && (group_bcast_q[Groups-1].op.op == BcastResync) &&
      (group_bcast_q[Groups-1].op.column == core_col_i);
  assign chain_ready[CORE_ROWS] = (credits_q != '0);
  assign send = chain_valid[CORE_ROWS] && chain_ready[CORE_ROWS];

  // Credits
  // The buffer is flushed at the same edge as the credits are refilled and the
  // link is cleared, so no credit is owed to an item that the flush dropped.
  always_comb begin
    credits_d = credits_q - CreditWidth'(send) + CreditWidth'(credit_return);
    link_valid_d = send;
    if (flush) begin
      credits_d = FullCredits;
      link_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= FullCredits;
      link_valid_q <= 1'b0;
    end else begin
      credits_q <= credits_d;
      link_valid_q <= link_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      link_item_q <= chain_item[CORE_ROWS];
    end
  end

  // End-of-column buffer
  nd_eoc_buffer #(
      .DEPTH(EocDepth)
  ) u_eoc_buffer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush),
      .in_valid_i      (link_valid_q),
      .in_item_i       (link_item_q),
      .credit_o        (credit_return),
      .held_o          (eoc_held),
      .hits_dropped_o  (buffer_hits_dropped),
      .eoc_valid_o     (eoc_valid_o),
      .eoc_item_o      (eoc_item_o),
      .eoc_pop_i       (eoc_pop_i),
      .readback_valid_o(readback_valid_o),
      .readback_item_o (readback_item_o),
      .readback_ready_i(readback_ready_i)
  );

  // Hits dropped at the foot of the column
  // The buffer gives its count one cycle after the flush, which is when we
  // add the record sent from the bottom core into the flushed link.
  logic [EocDropCountWidth-1:0] link_hits_dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_hits_dropped_q <= '0;
    end else begin
      link_hits_dropped_q <= '0;
      if (flush && send && (chain_item[CORE_ROWS].kind == ItemRecord)) begin
        link_hits_dropped_q <= EocDropCountWidth'(nd_record_hits(chain_item[CORE_ROWS].tot));
      end
    end
  end

  assign eoc_hits_dropped_o = buffer_hits_dropped + link_hits_dropped_q;

  // Crossing sums
  // The stamp in force at the crossing edge is captured with the edge and
  // starts down the column with the first stage one cycle later. Dropped reads
  // travel as one flag, because a broadcast word carries one operation and a
  // read in it names a single core.
  logic sum_start_q;
  logic [StampWidth-1:0] crossing_stamp_q;
  logic [Groups-1:0] stage_valid_q;
  logic [Groups-1:0][StampWidth-1:0] stage_stamp_q;
  logic [Groups-1:0] stage_hitor_q;
  logic [Groups-1:0][SumWidth-1:0] stage_stored_q;
  logic [Groups-1:0][SumWidth-1:0] stage_lost_q;
  logic [Groups-1:0][DropSumWidth-1:0] stage_hits_dropped_q;
  logic [Groups-1:0] stage_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_start_q <= 1'b0;
      crossing_stamp_q <= '0;
    end else begin
      sum_start_q <= group_stb_q[0];
      if (group_stb_q[0]) begin
        crossing_stamp_q <= group_bcast_q[0].stamp;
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
    logic drop_in;
    logic hitor_group;
    logic [SumWidth-1:0] stored_group;
    logic [SumWidth-1:0] lost_group;
    logic [DropSumWidth-1:0] hits_dropped_group;
    logic drop_group;

    if (group == 0) begin : gen_first
      assign enable = sum_start_q;
      assign stamp_in = crossing_stamp_q;
      assign hitor_in = 1'b0;
      assign stored_in = '0;
      assign lost_in = '0;
      assign hits_dropped_in = '0;
      assign drop_in = 1'b0;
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
        hits_dropped_group += DropSumWidth'(core_hits_dropped[row]);
        drop_group |= core_drop[row];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_valid_q[group] <= 1'b0;
        stage_stamp_q[group] <= '0;
        stage_hitor_q[group] <= 1'b0;
        stage_stored_q[group] <= '0;
        stage_lost_q[group] <= '0;
        stage_hits_dropped_q[group] <= '0;
        stage_drop_q[group] <= 1'b0;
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

  assign sum_valid_o   = stage_valid_q[Groups-1];
  assign sum_stamp_o   = stage_stamp_q[Groups-1];
  assign sum_hitor_o   = stage_hitor_q[Groups-1];
  assign sum_stored_o  = stage_stored_q[Groups-1];
  assign sum_lost_o    = stage_lost_q[Groups-1];
  assign sum_hits_dropped_o = stage_hits_dropped_q[Groups-1];
  assign sum_dropped_o = stage_drop_q[Groups-1];

  // Assertions
  `ND_ASSERT(credits_in_range_a, credits_q <= FullCredits, clk_i, rst_ni)
  `ND_ASSERT(no_send_without_credit_a, send |-> (credits_q != '0), clk_i, rst_ni)
  `ND_ASSERT(credit_not_overfilled_a, !(credit_return && !send && (credits_q == FullCredits)),
             clk_i, rst_ni)
  `ND_ASSERT(
      credits_conserved_a,
      (CreditWidth + 1)'(credits_q) + (CreditWidth + 1)'(link_valid_q) + (CreditWidth + 1)'(eoc_held) == (CreditWidth + 1)'(EocDepth),
      clk_i, rst_ni)
  `ND_ASSERT(
      bottom_handshake_a,
      (chain_valid[CORE_ROWS] && !chain_ready[CORE_ROWS] && !flush) |=> (chain_valid[CORE_ROWS] && $stable
      (chain_item[CORE_ROWS])), clk_i, rst_ni)
  `ND_ASSERT(one_drop_per_crossing_a, $onehot0(core_drop), clk_i, rst_ni)
  `ND_ASSERT(group_strobes_equal_a, (group_stb_q == '0) || (group_stb_q == '1), clk_i, rst_ni)
  `ND_ASSERT_KNOWN(inputs_known_a, {crossing_stb_i, column_enable_i, eoc_pop_i, readback_ready_i},
                   clk_i, rst_ni)
  `ND_COVER(out_of_credits_c, chain_valid[CORE_ROWS] && (credits_q == '0), clk_i, rst_ni)
  `ND_COVER(flush_drops_sent_record_c, flush && send && (chain_item[CORE_ROWS].kind == ItemRecord),
            clk_i, rst_ni)
  `ND_COVER(flush_with_items_c, flush && (eoc_held != '0), clk_i, rst_ni)

endmodule
