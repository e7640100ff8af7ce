// Per-column skip counts of the event builder and the late-data discard engine.
// A column that timed out owes the rest of its items for the skipped tags, up
// to their done markers. We pop those items from one such column per cycle,
// count their hits and report each late done marker so its table entry can be
// released. A column that owes a done marker for longer than the resync bound
// raises bound_hit_o until the resync is applied.

`include "nd_assert.svh"

module nd_builder_skip
  import nd_pkg::*;
#(
    parameter  int unsigned NUM_COLUMNS = 50,
    localparam int unsigned SkipWidth   = TagWidth + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic           [NUM_COLUMNS-1:0] eoc_valid_i,
    input  nd_chain_item_t [NUM_COLUMNS-1:0] eoc_item_i,
    input  logic           [NUM_COLUMNS-1:0] blocked_i,
    output logic           [NUM_COLUMNS-1:0] skipping_o,
    output logic           [NUM_COLUMNS-1:0] discard_pop_o,

    input logic                    timeout_i,
    input logic [CoreColWidth-1:0] timeout_column_i,
    input logic [    TagWidth-1:0] timeout_tag_i,
    input logic [ NUM_COLUMNS-1:0] ontime_done_i,

    input  logic                    apply_i,
    input  logic [CoreColWidth-1:0] apply_column_i,
    output logic [    TagWidth-1:0] apply_first_tag_o,
    output logic [   SkipWidth-1:0] apply_count_o,

    output logic                        late_done_o,
    output logic [        TagWidth-1:0] late_done_tag_o,
    output logic [MonitorStepWidth-1:0] late_discard_o,

    input logic [ResyncBoundWidth-1:0] resync_bound_i,
    output logic [NUM_COLUMNS-1:0] bound_hit_o
);

  localparam int unsigned StepWidth = 6;
  localparam int unsigned OwedWidth = ResyncBoundWidth + StepWidth;

  logic [NUM_COLUMNS-1:0][SkipWidth-1:0] skip_d, skip_q;
  logic [NUM_COLUMNS-1:0][TagWidth-1:0] oldest_d, oldest_q;
  logic [NUM_COLUMNS-1:0][OwedWidth-1:0] owed_d, owed_q;

  logic [NUM_COLUMNS-1:0] candidate;
  logic [NUM_COLUMNS-1:0] chosen;
  logic [NUM_COLUMNS-1:0] chosen_done;
  logic [RegionHitCountWidth-1:0] chosen_hits;
  logic chosen_record;
  logic [TagWidth-1:0] chosen_oldest;
  logic [TagWidth-1:0] chosen_tag;
  logic [MonitorStepWidth-1:0] late_discard_q;

  function automatic logic [RegionHitCountWidth-1:0] record_hits(
      input logic [RegionPixels-1:0][TotWidth-1:0] tot);
    logic [RegionHitCountWidth-1:0] hits;
    hits = '0;
    for (int pixel = 0; pixel < int'(RegionPixels); pixel++) begin
      hits = hits + RegionHitCountWidth'(tot[pixel] != '0);
    end
    return hits;
  endfunction

  // Discard arbitration, lowest column first
  for (genvar column = 0; column < NUM_COLUMNS; column++) begin : gen_candidate
    assign skipping_o[column] = (skip_q[column] != '0);
    assign candidate[column]  = skipping_o[column] && eoc_valid_i[column] && !blocked_i[column];
  end

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      chosen[column] = candidate[column] && !seen;
      seen = seen || candidate[column];
    end
  end

  always_comb begin
    chosen_hits = '0;
    chosen_record = 1'b0;
    chosen_oldest = '0;
    chosen_tag = '0;
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      chosen_done[column] = chosen[column] && (eoc_item_i[column].kind == ItemDone);
      if (chosen[column]) begin
        chosen_hits = chosen_hits | record_hits(eoc_item_i[column].tot);
        chosen_record = chosen_record | (eoc_item_i[column].kind == ItemRecord);
        chosen_oldest = chosen_oldest | oldest_q[column];
        chosen_tag = chosen_tag | eoc_item_i[column].tag;
      end
    end
  end

  assign discard_pop_o = chosen;
  assign late_done_o = |chosen_done;
  assign late_done_tag_o = chosen_oldest;

  // Skip count, oldest skipped tag and owed time of each column
  always_comb begin
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      logic skip_up;
      logic skip_down;
      skip_up = timeout_i && (timeout_column_i == CoreColWidth'(column));
      skip_down = chosen_done[column];
      skip_d[column] = skip_q[column] + SkipWidth'(skip_up) - SkipWidth'(skip_down);
      oldest_d[column] = oldest_q[column];
      owed_d[column] = owed_q[column];

      if (skip_up && (skip_q[column] == '0)) begin
        oldest_d[column] = timeout_tag_i;
      end else if (skip_down) begin
        oldest_d[column] = oldest_q[column] + 1'b1;
      end

      // Owed time counts every cycle in which the column owes a late done
      // marker, and only a done marker taken on time ends it. A column that
      // lost a token can deliver every marker late and never owe one for long,
      // so a late marker must not restart the count.
      if (ontime_done_i[column]) begin
        owed_d[column] = '0;
      end else if ((skip_q[column] != '0) && (owed_q[column] != '1)) begin
        owed_d[column] = owed_q[column] + 1'b1;
      end

      if (apply_i && (apply_column_i == CoreColWidth'(column))) begin
        skip_d[column] = '0;
        owed_d[column] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q <= '0;
      oldest_q <= '0;
      owed_q <= '0;
      late_discard_q <= '0;
    end else begin
      skip_q <= skip_d;
      oldest_q <= oldest_d;
      owed_q <= owed_d;
      late_discard_q <= chosen_record ? chosen_hits : '0;
    end
  end

  assign late_discard_o = late_discard_q;

  for (genvar column = 0; column < NUM_COLUMNS; column++) begin : gen_bound
    assign bound_hit_o[column] = skipping_o[column]
        && (owed_q[column][OwedWidth-1:StepWidth] > resync_bound_i);
  end

  // Held range of the column being resynced
  always_comb begin
    apply_first_tag_o = '0;
    apply_count_o = '0;
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      if (apply_column_i == CoreColWidth'(column)) begin
        apply_first_tag_o = oldest_q[column];
        apply_count_o = skip_q[column];
      end
    end
  end

  // Assertions
  `ND_ASSERT(discard_one_hot_a, $onehot0(discard_pop_o), clk_i, rst_ni)
  `ND_ASSERT(discard_not_empty_a, (discard_pop_o & ~eoc_valid_i) == '0, clk_i, rst_ni)
  `ND_ASSERT(late_done_tag_a, late_done_o |-> ((eoc_item_i[$clog2(discard_pop_o)
                              ].tag) == late_done_tag_o), clk_i, rst_ni)
  `ND_ASSERT(no_readback_in_eoc_a, (discard_pop_o & ~chosen_done) != '0 |-> chosen_record, clk_i,
             rst_ni)
  `ND_ASSERT(skip_no_wrap_a, timeout_i |-> (skip_q[timeout_column_i] < SkipWidth'(NumTags)), clk_i,
             rst_ni)
  `ND_ASSERT(
      skipped_tags_consecutive_a,
      (timeout_i && (skip_q[timeout_column_i] != '0)) |-> (timeout_tag_i == TagWidth'(oldest_q[timeout_column_i] + skip_q[timeout_column_i])),
      clk_i, rst_ni)

endmodule
