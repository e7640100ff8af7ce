// Formal harness of nd_builder_skip: the resync mark in owed cycles

`include "nd_assert.svh"

module formal_builder_skip
  import nd_pkg::*;
#(
    parameter int unsigned NUM_COLUMNS = 2
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic           [     NUM_COLUMNS-1:0] eoc_valid_i,
    input nd_chain_item_t [     NUM_COLUMNS-1:0] eoc_item_i,
    input logic           [     NUM_COLUMNS-1:0] blocked_i,
    input logic                                  timeout_i,
    input logic           [    CoreColWidth-1:0] timeout_column_i,
    input logic           [        TagWidth-1:0] timeout_tag_i,
    input logic           [     NUM_COLUMNS-1:0] ontime_done_i,
    input logic                                  apply_i,
    input logic           [    CoreColWidth-1:0] apply_column_i,
    input logic           [ResyncBoundWidth-1:0] resync_bound_i
);

  localparam int unsigned SkipWidth = TagWidth + 1;
  localparam int unsigned StepCycles = 64;
  localparam int unsigned StepWidth = $clog2(StepCycles);
  localparam int unsigned UnitOwedWidth = ResyncBoundWidth + StepWidth;
  localparam int unsigned UnitOwedMax = (1 << UnitOwedWidth) - 1;
  localparam int unsigned OwedWidth = UnitOwedWidth + 2;

  logic [NUM_COLUMNS-1:0] skipping;
  logic [NUM_COLUMNS-1:0] discard_pop;
  logic [TagWidth-1:0] apply_first_tag;
  logic [SkipWidth-1:0] apply_count;
  logic late_done;
  logic [TagWidth-1:0] late_done_tag;
  logic [MonitorStepWidth-1:0] late_discard;
  logic [NUM_COLUMNS-1:0] bound_hit;

  nd_builder_skip #(
      .NUM_COLUMNS(NUM_COLUMNS)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .eoc_valid_i      (eoc_valid_i),
      .eoc_item_i       (eoc_item_i),
      .blocked_i        (blocked_i),
      .skipping_o       (skipping),
      .discard_pop_o    (discard_pop),
      .timeout_i        (timeout_i),
      .timeout_column_i (timeout_column_i),
      .timeout_tag_i    (timeout_tag_i),
      .ontime_done_i    (ontime_done_i),
      .apply_i          (apply_i),
      .apply_column_i   (apply_column_i),
      .apply_first_tag_o(apply_first_tag),
      .apply_count_o    (apply_count),
      .late_done_o      (late_done),
      .late_done_tag_o  (late_done_tag),
      .late_discard_o   (late_discard),
      .resync_bound_i   (resync_bound_i),
      .bound_hit_o      (bound_hit)
  );

  // Reset in the first cycle, and a fixed bound
  logic started_q = 1'b0;
  logic [ResyncBoundWidth-1:0] bound_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    bound_q   <= resync_bound_i;
  end

  start_in_reset_m :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  bound_fixed_m :
  assume property (@(posedge clk_i) !started_q || (resync_bound_i == bound_q));

  // Builder side
  // A timeout names a real column that skips fewer than 32 tags, and a done
  // marker is taken on time only from a column that is not skipping.
  timeout_column_m :
  assume property (@(posedge clk_i) !timeout_i
      || ((timeout_column_i < CoreColWidth'(NUM_COLUMNS))
          && (dut.skip_q[timeout_column_i] < SkipWidth'(NumTags))));
  ontime_not_skipping_m :
  assume property (@(posedge clk_i) (ontime_done_i & skipping) == '0);

  // Owed cycles of each column
  // Every cycle in which the column owes a late done marker counts, and only
  // a done marker taken on time or a resync of the column restarts the count.
  // Our count is two bits wider than the unit's, so it passes the mark at the
  // largest bound before it saturates.
  for (genvar column = 0; column < NUM_COLUMNS; column++) begin : gen_column
    logic cleared;
    logic [OwedWidth-1:0] owed_cycles_q;
    logic [OwedWidth-1:0] mark_after;
    logic [OwedWidth-1:0] mark_by;

    assign cleared = ontime_done_i[column]
        || (apply_i && (apply_column_i == CoreColWidth'(column)));
    assign mark_after = OwedWidth'(bound_q) * StepCycles;
    assign mark_by = (OwedWidth'(bound_q) + 1'b1) * StepCycles;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owed_cycles_q <= '0;
      end else if (cleared) begin
        owed_cycles_q <= '0;
      end else if (skipping[column] && (owed_cycles_q != '1)) begin
        owed_cycles_q <= owed_cycles_q + 1'b1;
      end
    end

    // The mark in owed cycles
    // At the largest bound the unit's count saturates one cycle short of the
    // mark, so a column is never marked there.
    mark_after_bound_a :
    assert property (@(posedge clk_i) !rst_ni || !bound_hit[column]
        || (owed_cycles_q > mark_after));
    mark_within_step_a :
    assert property (@(posedge clk_i) !rst_ni || !skipping[column] || (bound_q == '1)
        || (owed_cycles_q < mark_by) || bound_hit[column]);

    // Strengthening for induction
    owed_cycles_match_a :
    assert property (@(posedge clk_i) !rst_ni
        || (OwedWidth'(dut.owed_q[column]) == ((owed_cycles_q > OwedWidth'(UnitOwedMax))
            ? OwedWidth'(UnitOwedMax) : owed_cycles_q)));
  end

endmodule
