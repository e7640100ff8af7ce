// Event builder: merges the 50 end-of-column buffers, which sit beside it at
// the far ends of the column links, into events in tag order.
// For each tag we hand over a header, then the records of columns 0 to 49 in
// order, up to each column's done marker, then an end item and the rejection
// marker of the entry. Every cycle the columns from the current one up to the
// first column that is not ready with its done marker are popped as a group,
// and a record of that first column goes out in the same cycle, so the event
// costs one cycle per record. A column that starves the builder for the
// programmed timeout gets a timeout item and is skipped for that tag.

`include "nd_assert.svh"

module nd_event_builder
  import nd_pkg::*;
#(
    parameter int unsigned NUM_COLUMNS = 50
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic           [NUM_COLUMNS-1:0] eoc_valid_i,
    input  nd_chain_item_t [NUM_COLUMNS-1:0] eoc_item_i,
    output logic           [NUM_COLUMNS-1:0] eoc_pop_o,

    input logic           [NumTags-1:0] entry_valid_i,
    input logic           [NumTags-1:0] tag_closed_i,
    input nd_trig_entry_t [NumTags-1:0] entries_i,

    output logic                      emit_o,
    output logic       [TagWidth-1:0] emit_tag_o,
    output logic                      release_o,
    output logic       [TagWidth-1:0] release_tag_o,
    input  logic                      marker_pending_i,
    input  nd_marker_t                marker_i,
    output logic                      marker_take_o,

    output logic                    resync_req_o,
    output logic [CoreColWidth-1:0] resync_column_o,
    output logic [ TagSeqWidth-1:0] resync_tag_o,
    input  logic                    resync_ack_i,
    input  logic [ NUM_COLUMNS-1:0] flushed_i,

    input logic [NUM_COLUMNS-1:0] column_enable_i,
    input logic [BuildTimeoutWidth-1:0] build_timeout_i,
    input logic [ResyncBoundWidth-1:0] resync_bound_i,

    output logic           out_valid_o,
    input  logic           out_ready_i,
    output nd_build_item_t out_item_o,

    output logic [MonitorStepWidth-1:0] hits_out_o,
    output logic                        timeout_o,
    output logic                        resync_o,
    output logic                        stall_o,
    output logic [MonitorStepWidth-1:0] late_discard_o
);

  localparam int unsigned SkipWidth = TagWidth + 1;
  localparam int unsigned StarveWidth = 16;
  localparam int unsigned ItemWidth = $bits(nd_build_item_t);
  localparam int unsigned OutputDepth = 2;

  typedef enum logic [1:0] {
    StateIdle,
    StateColumns,
    StateEnd,
    StateReject
  } state_e;

  function automatic logic [RegionHitCountWidth-1:0] record_hits(
      input logic [RegionPixels-1:0][TotWidth-1:0] tot);
    logic [RegionHitCountWidth-1:0] hits;
    hits = '0;
    for (int pixel = 0; pixel < int'(RegionPixels); pixel++) begin
      hits = hits + RegionHitCountWidth'(tot[pixel] != '0);
    end
    return hits;
  endfunction

  state_e state_d, state_q;
  logic [TagWidth-1:0] tag_d, tag_q;
  logic [CoreColWidth-1:0] column_d, column_q;
  logic [StarveWidth-1:0] starve_d, starve_q;
  nd_trig_entry_t entry_d, entry_q;
  nd_marker_t reject_d, reject_q;
  logic [TagWidth-1:0] port_tag_q;
  logic timeout_q;

  // Column state from the skip tracker and resync unit
  logic [NUM_COLUMNS-1:0] enabled;
  logic [NUM_COLUMNS-1:0] blocked;
  logic [NUM_COLUMNS-1:0] skipping;
  logic [NUM_COLUMNS-1:0] discard_pop;
  logic apply;
  logic [CoreColWidth-1:0] apply_column;
  logic [TagWidth-1:0] apply_first_tag;
  logic [SkipWidth-1:0] apply_count;
  logic [NUM_COLUMNS-1:0] bound_hit;
  logic late_done;
  logic [TagWidth-1:0] late_done_tag;
  logic [NumTags-1:0] finished;

  // Output queue
  logic push;
  logic push_ready;
  nd_build_item_t push_item;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(OutputDepth+1)-1:0] output_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic handed;

  // Column scan
  logic [NUM_COLUMNS-1:0] head_done;
  logic [NUM_COLUMNS-1:0] head_record;
  logic [NUM_COLUMNS-1:0] passable;
  logic [NUM_COLUMNS-1:0] ahead;
  logic [NUM_COLUMNS-1:0] stop_candidate;
  logic [NUM_COLUMNS-1:0] stop;
  logic [NUM_COLUMNS-1:0] group;
  logic [NUM_COLUMNS-1:0] group_pop;
  logic [NUM_COLUMNS-1:0] record_pop;
  logic any_stop;
  logic [CoreColWidth-1:0] stop_column;
  nd_chain_item_t stop_item;
  logic stop_record;
  logic stop_empty;

  // Decisions of this cycle
  logic building;
  logic tag_free;
  logic take_marker;
  logic start_event;
  logic send_record;
  logic send_end;
  logic starved;
  logic same_wait;
  logic timeout_due;
  logic send_timeout;
  logic finish_event;
  logic [RejectCountWidth-1:0] reject_count;

  // Column scan
  for (genvar column = 0; column < NUM_COLUMNS; column++) begin : gen_head
    assign head_done[column] = eoc_valid_i[column] && (eoc_item_i[column].kind == ItemDone)
        && (eoc_item_i[column].tag == tag_q);
    assign head_record[column] = eoc_valid_i[column] && (eoc_item_i[column].kind == ItemRecord);
    assign passable[column] = !blocked[column]
        && (!enabled[column] || (!skipping[column] && head_done[column]));
    assign ahead[column] = (CoreColWidth'(column) >= column_q);
  end

  assign stop_candidate = ahead & ~passable;

  always_comb begin
    logic seen;
    seen = 1'b0;
    stop_column = '0;
    stop_item = '0;
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      stop[column]  = stop_candidate[column] && !seen;
      seen          = seen || stop_candidate[column];
      group[column] = ahead[column] && !seen;
      if (stop[column]) begin
        stop_column = CoreColWidth'(column);
      end
      stop_item = stop_item | (stop[column] ? eoc_item_i[column] : '0);
    end
  end

  assign any_stop = (stop_candidate != '0);

  // The first column that is not ready: a record to pass, or nothing to wait on
  assign stop_record = |(stop & head_record & enabled & ~skipping & ~blocked);
  assign stop_empty = |(stop & ~eoc_valid_i & enabled & ~blocked);

  assign building = (state_q == StateColumns);
  assign group_pop = building ? (group & enabled & head_done) : '0;

  // Events and markers
  assign tag_free = !finished[tag_q] && !(release_o && (release_tag_o == tag_q));
  assign take_marker = (state_q == StateIdle) && marker_pending_i && push_ready;
  assign start_event = (state_q == StateIdle) && !marker_pending_i && entry_valid_i[tag_q]
      && tag_free && push_ready;

  assign send_record = building && stop_record && push_ready;

  // The pop of the record is built from the stop column alone, without the
  // reduction over all columns behind send_record, to keep the path from the
  // buffer heads back to their pops short. Both agree because stop is one-hot.
  assign record_pop = (building && push_ready) ? (stop & head_record & enabled & ~skipping
      & ~blocked) : '0;

  // Timeout on starved cycles after the close, never on stalled ones. The
  // table marks a close only while the entry is held, and the entry of the
  // tag we build stays held, so a reused tag starts unclosed.
  assign starved = building && stop_empty && tag_closed_i[tag_q] && !stall_o;

  // starve_q is the count of column_q and carries over only while the builder
  // keeps waiting there, so a column reached in this cycle starts from 0. We
  // read that wait from column_q's own flags instead of comparing stop_column,
  // which keeps the priority scan one gate away from the timeout.
  always_comb begin
    same_wait = 1'b0;
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      if (column_q == CoreColWidth'(column)) begin
        same_wait = !eoc_valid_i[column] && enabled[column] && !blocked[column];
      end
    end
  end

  assign timeout_due = (build_timeout_i == '0) || (same_wait && (starve_q >= build_timeout_i));
  assign send_timeout = starved && timeout_due && push_ready;

  assign send_end = ((building && !any_stop) || (state_q == StateEnd)) && push_ready;
  assign reject_count = entries_i[tag_q].reject_count;
  assign finish_event = (send_end && (reject_count == '0)) || ((state_q == StateReject)
      && push_ready);

  always_comb begin
    state_d = state_q;
    tag_d = tag_q;
    column_d = column_q;
    starve_d = starve_q;
    entry_d = entry_q;
    reject_d = reject_q;
    push = 1'b0;
    push_item = '0;

    case (state_q)
      StateIdle: begin
        if (take_marker) begin
          push = 1'b1;
          push_item.kind = BuildMarker;
          push_item.marker = marker_i;
        end else if (start_event) begin
          push = 1'b1;
          push_item.kind = BuildHeader;
          push_item.entry = entries_i[tag_q];
          entry_d = entries_i[tag_q];
          column_d = '0;
          starve_d = '0;
          state_d = StateColumns;
        end
      end

      StateColumns: begin
        if (any_stop) begin
          column_d = stop_column;
        end
        if (send_record) begin
          push = 1'b1;
          push_item.kind = BuildRecord;
          push_item.column = stop_column;
          push_item.core_row = stop_item.core_row;
          push_item.region = stop_item.region;
          push_item.tot = stop_item.tot;
          push_item.stamp_low = stop_item.stamp_low;
          push_item.fine = stop_item.fine;
        end else if (send_timeout) begin
          push = 1'b1;
          push_item.kind = BuildTimeout;
          push_item.column = stop_column;
          column_d = stop_column + 1'b1;
        end else if (!any_stop) begin
          state_d = StateEnd;
        end

        // Starved cycles of one wait
        if (!stop_empty || send_timeout) begin
          starve_d = '0;
        end else if (!same_wait) begin
          starve_d = StarveWidth'(starved);
        end else if (starved && (starve_q != '1)) begin
          starve_d = starve_q + 1'b1;
        end
      end

      StateEnd: begin
      end

      StateReject: begin
        if (push_ready) begin
          push = 1'b1;
          push_item.kind = BuildMarker;
          push_item.marker = reject_q;
        end
      end

      default: begin
        state_d = StateIdle;
      end
    endcase

    if (send_end) begin
      push = 1'b1;
      push_item = '0;
      push_item.kind = BuildEnd;
      reject_d.first_l1id = entry_q.reject_l1id;
      reject_d.count = reject_count;
      state_d = (reject_count == '0) ? StateIdle : StateReject;
    end

    if (finish_event) begin
      state_d = StateIdle;
      tag_d   = tag_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      tag_q <= '0;
      column_q <= '0;
      starve_q <= '0;
      entry_q <= '0;
      reject_q <= '0;
      port_tag_q <= '0;
      timeout_q <= 1'b0;
    end else begin
      state_q <= state_d;
      tag_q <= tag_d;
      column_q <= column_d;
      starve_q <= starve_d;
      entry_q <= entry_d;
      reject_q <= reject_d;
      timeout_q <= send_timeout;
      if (handed && (out_item_o.kind == BuildEnd)) begin
        port_tag_q <= port_tag_q + 1'b1;
      end
    end
  end

  assign eoc_pop_o = group_pop | record_pop | discard_pop;
  assign emit_o = start_event;
  assign emit_tag_o = tag_q;
  assign marker_take_o = take_marker;

  // Output queue
  nd_fifo #(
      .WIDTH(ItemWidth),
      .DEPTH(OutputDepth)
  ) u_output (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (push_ready),
      .in_data_i  (push_item),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_item_o),
      .count_o    (output_count)
  );

  assign handed = out_valid_o && out_ready_i;

  // Skipped columns and late data
  nd_builder_skip #(
      .NUM_COLUMNS(NUM_COLUMNS)
  ) u_skip (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .eoc_valid_i      (eoc_valid_i),
      .eoc_item_i       (eoc_item_i),
      .blocked_i        (blocked),
      .skipping_o       (skipping),
      .discard_pop_o    (discard_pop),
      .timeout_i        (send_timeout),
      .timeout_column_i (stop_column),
      .timeout_tag_i    (tag_q),
      .ontime_done_i    (group_pop),
      .apply_i          (apply),
      .apply_column_i   (apply_column),
      .apply_first_tag_o(apply_first_tag),
      .apply_count_o    (apply_count),
      .late_done_o      (late_done),
      .late_done_tag_o  (late_done_tag),
      .late_discard_o   (late_discard_o),
      .resync_bound_i   (resync_bound_i),
      .bound_hit_o      (bound_hit)
  );

  // Entry release
  nd_builder_release #(
      .NUM_COLUMNS(NUM_COLUMNS)
  ) u_release (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .timeout_i        (send_timeout),
      .timeout_tag_i    (tag_q),
      .late_done_i      (late_done),
      .late_done_tag_i  (late_done_tag),
      .apply_i          (apply),
      .apply_first_tag_i(apply_first_tag),
      .apply_count_i    (apply_count),
      .event_done_i     (handed && (out_item_o.kind == BuildEnd)),
      .event_done_tag_i (port_tag_q),
      .finished_o       (finished),
      .release_o        (release_o),
      .release_tag_o    (release_tag_o)
  );

  // Column resync
  nd_builder_resync #(
      .NUM_COLUMNS(NUM_COLUMNS)
  ) u_resync (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .column_enable_i(column_enable_i),
      .bound_hit_i    (bound_hit),
      .enable_o       (enabled),
      .blocked_o      (blocked),
      .build_tag_i    (tag_q),
      .scanning_i     (building),
      .scan_column_i  (column_q),
      .finishing_i    ((state_q == StateEnd) || (state_q == StateReject)),
      .resync_req_o   (resync_req_o),
      .resync_column_o(resync_column_o),
      .resync_tag_o   (resync_tag_o),
      .resync_ack_i   (resync_ack_i),
      .flushed_i      (flushed_i),
      .apply_o        (apply),
      .apply_column_o (apply_column),
      .resync_o       (resync_o)
  );

  // Monitor pulses
  assign hits_out_o = (handed && (out_item_o.kind == BuildRecord)) ? record_hits(
      out_item_o.tot
  ) : '0;
  assign timeout_o = timeout_q;
  assign stall_o = out_valid_o && !out_ready_i;

  // Assertions
`ifndef SYNTHESIS
  logic [TagWidth-1:0] next_header_tag_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_header_tag_q <= '0;
    end else if (emit_o) begin
      next_header_tag_q <= emit_tag_o + 1'b1;
    end
  end
  `ND_ASSERT(header_tag_order_a, emit_o |-> (emit_tag_o == next_header_tag_q), clk_i, rst_ni)
`endif
  `ND_ASSERT(header_entry_valid_a, emit_o |-> entry_valid_i[emit_tag_o], clk_i, rst_ni)
  `ND_ASSERT(release_only_held_a, release_o |-> entry_valid_i[release_tag_o], clk_i, rst_ni)
  `ND_ASSERT(one_record_per_cycle_a, $onehot0(record_pop), clk_i, rst_ni)
  `ND_ASSERT(record_pop_of_stop_a, record_pop == (send_record ? stop : '0), clk_i, rst_ni)
  `ND_ASSERT(no_pop_of_empty_a, (eoc_pop_o & ~eoc_valid_i) == '0, clk_i, rst_ni)
  `ND_ASSERT(pops_disjoint_a, ((group_pop | record_pop) & discard_pop) == '0, clk_i, rst_ni)
  `ND_ASSERT(no_pop_of_blocked_a, (eoc_pop_o & blocked) == '0, clk_i, rst_ni)
  `ND_ASSERT(record_of_current_tag_a, send_record |-> (stop_item.tag == tag_q), clk_i, rst_ni)
  `ND_ASSERT(
      no_stray_done_a,
      !(building && any_stop && !stop_record && !stop_empty && ((stop & blocked) == '0) && ((stop & enabled & ~skipping) != '0)),
      clk_i, rst_ni)
  `ND_ASSERT(timeout_after_close_a, send_timeout |-> tag_closed_i[tag_q], clk_i, rst_ni)
  `ND_ASSERT(building_held_a, building |-> entry_valid_i[tag_q], clk_i, rst_ni)
  `ND_ASSERT(closed_only_held_a, (tag_closed_i & ~entry_valid_i) == '0, clk_i, rst_ni)
  `ND_ASSERT(same_wait_at_stop_a,
             (building && same_wait) |-> (stop_empty && (stop_column == column_q)), clk_i, rst_ni)
  `ND_ASSERT(starve_only_in_event_a, (starve_q != '0) |-> building, clk_i, rst_ni)
  `ND_ASSERT_HANDSHAKE(output_handshake_a, out_valid_o, out_ready_i, out_item_o, clk_i, rst_ni)
  `ND_ASSERT_KNOWN(output_known_a, {out_valid_o, eoc_pop_o, emit_o, release_o, marker_take_o,
                                    resync_req_o}, clk_i, rst_ni)

endmodule
