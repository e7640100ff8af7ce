// Formal harness of nd_event_builder: tag order, record ownership, release and timeout progress.
// The end-of-column buffers and the trigger table are small models driven by
// free inputs. Column enables stay set and the resync bound is at its maximum,
// so no resync is requested (checked below). With LIVENESS defined the
// downstream is always ready and every column stays empty. With COLUMN_WAIT
// defined only the column timeout is checked, for a timeout of TIMEOUT_WIDTH
// bits. ORDER_INDUCTION adds the invariants that the induction proofs need.

`include "nd_assert.svh"

module formal_event_builder
  import nd_pkg::*;
#(
    parameter int unsigned NUM_COLUMNS   = 2,
    parameter int unsigned TIMEOUT_WIDTH = 2
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic [  NUM_COLUMNS-1:0]                       item_valid_i,
    input logic [  NUM_COLUMNS-1:0]                       item_done_i,
    input logic [  NUM_COLUMNS-1:0][RegionIndexWidth-1:0] item_region_i,
    input logic [  NUM_COLUMNS-1:0][    RegionPixels-1:0] item_hits_i,
    input logic                                           accept_i,
    input logic                                           accept_reject_i,
    input logic [    L1idWidth-1:0]                       accept_reject_l1id_i,
    input logic                                           close_i,
    input logic                                           marker_i,
    input logic                                           out_ready_i,
    input logic [TIMEOUT_WIDTH-1:0]                       timeout_i
);

  localparam int unsigned ColumnWidth = $clog2(NUM_COLUMNS + 1);

  // Builder
  logic           [ NUM_COLUMNS-1:0] eoc_valid;
  nd_chain_item_t [ NUM_COLUMNS-1:0] eoc_item;
  logic           [ NUM_COLUMNS-1:0] eoc_pop;
  logic           [     NumTags-1:0] held_q;
  logic           [     NumTags-1:0] closed_q;
  nd_trig_entry_t [     NumTags-1:0] entries;
  logic                              emit;
  logic           [    TagWidth-1:0] emit_tag;
  logic                              release_valid;
  logic           [    TagWidth-1:0] release_tag;
  logic                              marker_pending_q;
  logic                              marker_take;
  logic                              resync_req;
  logic           [CoreColWidth-1:0] resync_column;
  logic           [ TagSeqWidth-1:0] resync_tag;
  logic                              out_valid;
  logic                              out_ready;
  nd_build_item_t                    out_item;
  logic           [             2:0] hits_out;
  logic                              timeout_pulse;
  logic                              resync_pulse;
  logic                              stall;
  logic           [             2:0] late_discard;

`ifdef LIVENESS
  assign out_ready = 1'b1;
`else
  assign out_ready = out_ready_i;
`endif

  nd_event_builder #(
      .NUM_COLUMNS(NUM_COLUMNS)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .eoc_valid_i     (eoc_valid),
      .eoc_item_i      (eoc_item),
      .eoc_pop_o       (eoc_pop),
      .entry_valid_i   (held_q),
      .tag_closed_i    (closed_q),
      .entries_i       (entries),
      .emit_o          (emit),
      .emit_tag_o      (emit_tag),
      .release_o       (release_valid),
      .release_tag_o   (release_tag),
      .marker_pending_i(marker_pending_q),
      .marker_i        ('0),
      .marker_take_o   (marker_take),
      .resync_req_o    (resync_req),
      .resync_column_o (resync_column),
      .resync_tag_o    (resync_tag),
      .resync_ack_i    (1'b0),
      .flushed_i       ('0),
      .column_enable_i ('1),
      .build_timeout_i (BuildTimeoutWidth'(timeout_i)),
      .resync_bound_i  ('1),
      .out_valid_o     (out_valid),
      .out_ready_i     (out_ready),
      .out_item_o      (out_item),
      .hits_out_o      (hits_out),
      .timeout_o       (timeout_pulse),
      .resync_o        (resync_pulse),
      .stall_o         (stall),
      .late_discard_o  (late_discard)
  );

  // Reset in the first cycle, and a fixed timeout
  logic                     started_q = 1'b0;
  logic [TIMEOUT_WIDTH-1:0] timeout_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    timeout_q <= timeout_i;
  end

  start_in_reset_m :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  timeout_fixed_m :
  assume property (@(posedge clk_i) !started_q || (timeout_i == timeout_q));

  // Trigger table
  // Tags are accepted and closed in order, and an entry stays held until the
  // builder releases it. An entry's rejection carries a free L1ID.
  logic [ TagWidth-1:0] next_tag_q;
  logic [ TagWidth-1:0] close_tag_q;
  logic [  NumTags-1:0] rejects_q;
  logic [L1idWidth-1:0] reject_l1id_q[NumTags];
  logic                 accept;
  logic                 close;

  assign accept = accept_i && !held_q[next_tag_q];
  assign close  = close_i && held_q[close_tag_q] && !closed_q[close_tag_q];

  for (genvar tag = 0; tag < NumTags; tag++) begin : gen_reject_l1id
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reject_l1id_q[tag] <= '0;
      end else if (accept && (next_tag_q == TagWidth'(tag))) begin
        reject_l1id_q[tag] <= accept_reject_l1id_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      closed_q <= '0;
      rejects_q <= '0;
      next_tag_q <= '0;
      close_tag_q <= '0;
      marker_pending_q <= 1'b0;
    end else begin
      if (accept) begin
        held_q[next_tag_q] <= 1'b1;
        rejects_q[next_tag_q] <= accept_reject_i;
        next_tag_q <= next_tag_q + 1'b1;
      end
      if (close) begin
        closed_q[close_tag_q] <= 1'b1;
        close_tag_q <= close_tag_q + 1'b1;
      end
      if (release_valid) begin
        held_q[release_tag]   <= 1'b0;
        closed_q[release_tag] <= 1'b0;
      end
      if (marker_i) begin
        marker_pending_q <= 1'b1;
      end else if (marker_take) begin
        marker_pending_q <= 1'b0;
      end
    end
  end

  for (genvar tag = 0; tag < NumTags; tag++) begin : gen_entry
    always_comb begin
      entries[tag] = '0;
      entries[tag].ext_tag = ExtTagWidth'(tag);
      entries[tag].reject_count = RejectCountWidth'(rejects_q[tag]);
      entries[tag].reject_l1id = reject_l1id_q[tag];
    end
  end

  // End-of-column buffers
  // Each column sends the items of its tags in order, records and then the
  // done marker, and only for held tags, a done marker only once the tag has
  // closed. A record carries its tag in core_row so that the output can be
  // checked against the event it lands in.
  logic [NUM_COLUMNS-1:0][TagWidth-1:0] column_tag_q;

  for (genvar column = 0; column < NUM_COLUMNS; column++) begin : gen_column
    logic                popped;
    logic [TagWidth-1:0] next_column_tag;
    logic                load;
    logic                allowed;
    logic                done;

    assign popped = eoc_pop[column];
    assign next_column_tag = column_tag_q[column]
        + TagWidth'(popped && (eoc_item[column].kind == ItemDone));
    assign done = item_done_i[column];
    assign allowed = held_q[next_column_tag] && (!done || closed_q[next_column_tag]);
`ifdef LIVENESS
    assign load = 1'b0;
`else
    assign load = (!eoc_valid[column] || popped) && item_valid_i[column] && allowed;
`endif

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        column_tag_q[column] <= '0;
        eoc_valid[column] <= 1'b0;
        eoc_item[column] <= '0;
      end else begin
        column_tag_q[column] <= next_column_tag;
        if (load) begin
          eoc_valid[column] <= 1'b1;
          eoc_item[column] <= '0;
          eoc_item[column].kind <= done ? ItemDone : ItemRecord;
          eoc_item[column].tag <= next_column_tag;
          if (!done) begin
            eoc_item[column].core_row <= CoreRowWidth'(next_column_tag);
            eoc_item[column].region   <= item_region_i[column];
            for (int pixel = 0; pixel < RegionPixels; pixel++) begin
              eoc_item[column].tot[pixel] <= TotWidth'(item_hits_i[column][pixel]);
            end
          end
        end else if (popped) begin
          eoc_valid[column] <= 1'b0;
        end
      end
    end
  end

  // Output port
  logic                              handed;
  logic                              handed_header;
  logic                              handed_end;
  logic                              handed_column;
  logic                              in_event_q;
  logic           [    TagWidth-1:0] event_tag_q;
  logic           [    TagWidth-1:0] emit_next_q;
  logic           [     NumTags-1:0] ended_q;
  logic                              have_column_q;
  logic           [CoreColWidth-1:0] last_column_q;
  logic                              last_timeout_q;
  logic                              stalled_q;
  nd_build_item_t                    stalled_item_q;
  // Marker owed after the last end item, with its entry's rejections
  logic                              owed_q;
  nd_marker_t                        owed_marker_q;

  assign handed = out_valid && out_ready;
  assign handed_header = handed && (out_item.kind == BuildHeader);
  assign handed_end = handed && (out_item.kind == BuildEnd);
  assign handed_column = handed && ((out_item.kind == BuildRecord) || (out_item.kind == BuildTimeout));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_event_q <= 1'b0;
      event_tag_q <= '0;
      emit_next_q <= '0;
      ended_q <= '0;
      have_column_q <= 1'b0;
      last_column_q <= '0;
      last_timeout_q <= 1'b0;
      stalled_q <= 1'b0;
      stalled_item_q <= '0;
      owed_q <= 1'b0;
      owed_marker_q <= '0;
    end else begin
      if (emit) begin
        emit_next_q <= emit_tag + 1'b1;
      end
      if (accept) begin
        ended_q[next_tag_q] <= 1'b0;
      end
      if (handed_header) begin
        in_event_q <= 1'b1;
        have_column_q <= 1'b0;
      end
      if (handed_end) begin
        in_event_q <= 1'b0;
        event_tag_q <= event_tag_q + 1'b1;
        ended_q[event_tag_q] <= 1'b1;
        owed_q <= (entries[event_tag_q].reject_count != '0);
        owed_marker_q.first_l1id <= entries[event_tag_q].reject_l1id;
        owed_marker_q.count <= entries[event_tag_q].reject_count;
      end else if (handed) begin
        owed_q <= 1'b0;
      end
      if (handed_column) begin
        have_column_q  <= 1'b1;
        last_column_q  <= out_item.column;
        last_timeout_q <= (out_item.kind == BuildTimeout);
      end
      stalled_q <= out_valid && !out_ready;
      stalled_item_q <= out_item;
    end
  end

  // Records in flight
  // A record popped from a column that is not skipping must reach the output
  // before the end item of its event, and each one exactly once. Late records
  // of a skipping column are discarded and not counted.
  localparam int unsigned FlightWidth = 3;
  logic [NUM_COLUMNS-1:0] record_head;
  logic                   record_taken;
  logic                   handed_record;
  logic [FlightWidth-1:0] in_flight_q;

  for (genvar column = 0; column < NUM_COLUMNS; column++) begin : gen_record_head
    assign record_head[column] = eoc_valid[column] && (eoc_item[column].kind == ItemRecord);
  end

  assign record_taken  = ((eoc_pop & record_head & ~dut.skipping) != '0);
  assign handed_record = handed && (out_item.kind == BuildRecord);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + FlightWidth'(record_taken) - FlightWidth'(handed_record);
    end
  end

`ifndef COLUMN_WAIT
  // Tag order
  emit_order_a :
  assert property (@(posedge clk_i) !rst_ni || !emit || (emit_tag == emit_next_q));
  emit_held_a :
  assert property (@(posedge clk_i) !rst_ni || !emit || held_q[emit_tag]);
  header_order_a :
  assert property (@(posedge clk_i) !rst_ni || !handed_header
      || (!in_event_q && (out_item.entry.ext_tag == ExtTagWidth'(event_tag_q))));
  end_in_event_a :
  assert property (@(posedge clk_i) !rst_ni || !handed_end || in_event_q);
  marker_between_events_a :
  assert property (@(posedge clk_i) !rst_ni || !handed
      || (out_item.kind != BuildMarker) || !in_event_q);
  reject_marker_a :
  assert property (@(posedge clk_i) !rst_ni || !handed || !owed_q
      || ((out_item.kind == BuildMarker) && (out_item.marker == owed_marker_q)));
  kind_known_a :
  assert property (@(posedge clk_i) !rst_ni || !out_valid
      || (out_item.kind inside {BuildHeader, BuildRecord, BuildTimeout, BuildEnd, BuildMarker}));

  // Records of the current tag, columns in order
  column_in_event_a :
  assert property (@(posedge clk_i) !rst_ni || !handed_column || in_event_q);
  record_tag_a :
  assert property (@(posedge clk_i) !rst_ni || !handed || (out_item.kind != BuildRecord)
      || (out_item.core_row == CoreRowWidth'(event_tag_q)));
  column_in_range_a :
  assert property (@(posedge clk_i) !rst_ni || !handed_column
      || (out_item.column < CoreColWidth'(NUM_COLUMNS)));
  column_order_a :
  assert property (@(posedge clk_i) !rst_ni || !handed_column || !have_column_q
      || (out_item.column > last_column_q) || ((out_item.column == last_column_q) && !last_timeout_q));

  // Release and pops
  release_held_a :
  assert property (@(posedge clk_i) !rst_ni || !release_valid
      || (held_q[release_tag] && ended_q[release_tag]));
  one_record_taken_a :
  assert property (@(posedge clk_i) !rst_ni || (((eoc_pop & record_head & ~dut.skipping)
      & ((eoc_pop & record_head & ~dut.skipping) - 1'b1)) == '0));
  record_once_a :
  assert property (@(posedge clk_i) !rst_ni || !handed_record || (in_flight_q != '0));
  records_before_end_a :
  assert property (@(posedge clk_i) !rst_ni || !handed_end || (in_flight_q == '0));
  pop_only_valid_a :
  assert property (@(posedge clk_i) !rst_ni || ((eoc_pop & ~eoc_valid) == '0));
  no_resync_a :
  assert property (@(posedge clk_i) !rst_ni || !resync_req);
  output_held_a :
  assert property (@(posedge clk_i) !rst_ni || !stalled_q
      || (out_valid && (out_item == stalled_item_q)));
`endif

`ifdef ORDER_INDUCTION
  // Strengthening for induction
  // The output queue is read item by item, and the event, tag and column
  // order after each queued item must agree with the builder's state. The
  // state codes are repeated here because the front end cannot reach the
  // builder's own enum.
  localparam logic [1:0] StateIdle = 2'd0;
  localparam logic [1:0] StateColumns = 2'd1;
  localparam logic [1:0] StateEnd = 2'd2;
  localparam logic [1:0] StateReject = 2'd3;

  logic [1:0] state;
  logic input_in_event;
  logic [1:0] queued;
  nd_build_item_t queue_item[2];
  logic [1:0] queue_valid;
  logic [2:0] in_before;
  logic [2:0][TagWidth-1:0] tag_before;
  logic [2:0] have_before;
  logic [2:0][CoreColWidth-1:0] last_before;
  logic [2:0] timeout_before;
  logic [1:0] item_ok;
  logic [FlightWidth-1:0] queued_records;
  logic [2:0] owed_before;
  nd_marker_t [2:0] owed_marker_before;

  assign state = 2'(dut.state_q);
  assign input_in_event = (state == StateColumns) || (state == StateEnd);
  assign queued = dut.u_output.count_q;
  assign queue_item[0] = dut.u_output.out_data_q;
  assign queue_item[1] = dut.u_output.read_pointer_q ? dut.u_output.storage_q[0]
      : dut.u_output.storage_q[1];
  assign queue_valid = {queued == 2'd2, queued != 2'd0};

  always_comb begin
    in_before[0] = in_event_q;
    tag_before[0] = event_tag_q;
    have_before[0] = have_column_q;
    last_before[0] = last_column_q;
    timeout_before[0] = last_timeout_q;
    owed_before[0] = owed_q;
    owed_marker_before[0] = owed_marker_q;
    queued_records = '0;
    for (int index = 0; index < 2; index++) begin
      in_before[index+1] = in_before[index];
      tag_before[index+1] = tag_before[index];
      have_before[index+1] = have_before[index];
      last_before[index+1] = last_before[index];
      timeout_before[index+1] = timeout_before[index];
      owed_before[index+1] = owed_before[index];
      owed_marker_before[index+1] = owed_marker_before[index];
      item_ok[index] = 1'b1;
      if (queue_valid[index]) begin
        owed_before[index+1] = 1'b0;
        case (queue_item[index].kind)
          BuildHeader: begin
            item_ok[index] = !in_before[index]
                && (queue_item[index].entry.ext_tag == ExtTagWidth'(tag_before[index]))
                && held_q[tag_before[index]] && !ended_q[tag_before[index]]
                && !dut.finished[tag_before[index]]
                && !(dut.u_release.release_q
                     && (dut.u_release.release_tag_q == tag_before[index]));
            in_before[index+1] = 1'b1;
            have_before[index+1] = 1'b0;
          end
          BuildEnd: begin
            item_ok[index] = in_before[index];
            in_before[index+1] = 1'b0;
            tag_before[index+1] = tag_before[index] + 1'b1;
            owed_before[index+1] = (entries[tag_before[index]].reject_count != '0);
            owed_marker_before[index+1].first_l1id = entries[tag_before[index]].reject_l1id;
            owed_marker_before[index+1].count = entries[tag_before[index]].reject_count;
          end
          BuildMarker: begin
            item_ok[index] = !in_before[index];
          end
          BuildRecord, BuildTimeout: begin
            item_ok[index] = in_before[index]
                && (queue_item[index].column < CoreColWidth'(NUM_COLUMNS))
                && (!have_before[index] || (queue_item[index].column > last_before[index])
                    || ((queue_item[index].column == last_before[index])
                        && !timeout_before[index]))
                && ((queue_item[index].kind != BuildRecord)
                    || (queue_item[index].core_row == CoreRowWidth'(tag_before[index])));
            have_before[index+1] = 1'b1;
            last_before[index+1] = queue_item[index].column;
            timeout_before[index+1] = (queue_item[index].kind == BuildTimeout);
            queued_records += FlightWidth'(queue_item[index].kind == BuildRecord);
          end
          default: begin
            item_ok[index] = 1'b0;
          end
        endcase
      end
    end
  end

  // Only the owed marker may follow an end item that owes one
  logic [1:0] owed_ok;

  for (genvar index = 0; index < 2; index++) begin : gen_owed
    assign owed_ok[index] = !queue_valid[index] || !owed_before[index]
        || ((queue_item[index].kind == BuildMarker)
            && (queue_item[index].marker == owed_marker_before[index]));
  end

  queue_items_a :
  assert property (@(posedge clk_i) !rst_ni || (item_ok == '1));
  queue_owed_a :
  assert property (@(posedge clk_i) !rst_ni || (owed_ok == '1));
  queue_owed_state_a :
  assert property (@(posedge clk_i) !rst_ni || ((owed_before[2] == (state == StateReject))
      && ((state != StateReject) || (dut.reject_q == owed_marker_before[2]))));
  entry_reject_l1id_a :
  assert property (@(posedge clk_i) !rst_ni || !input_in_event
      || (dut.entry_q.reject_l1id == entries[dut.tag_q].reject_l1id));
  queue_in_event_a :
  assert property (@(posedge clk_i) !rst_ni || (in_before[2] == input_in_event));
  queue_tag_a :
  assert property (@(posedge clk_i) !rst_ni
      || (tag_before[2] == (dut.tag_q + TagWidth'(state == StateReject))));
  queue_columns_a :
  assert property (@(posedge clk_i) !rst_ni || (state != StateColumns) || !have_before[2]
      || (last_before[2] < dut.column_q) || ((last_before[2] == dut.column_q) && !timeout_before[2]));
  queue_records_a :
  assert property (@(posedge clk_i) !rst_ni || (in_flight_q == queued_records));
  queue_count_a :
  assert property (@(posedge clk_i) !rst_ni || ((dut.u_output.count_q <= 2'd2)
      && (dut.u_output.full_q == (dut.u_output.count_q == 2'd2))
      && (dut.u_output.out_valid_q == (dut.u_output.count_q != '0))
      && ((dut.u_output.count_q != 2'd1)
          || (dut.u_output.write_pointer_q != dut.u_output.read_pointer_q))
      && ((dut.u_output.count_q == 2'd1)
          || (dut.u_output.write_pointer_q == dut.u_output.read_pointer_q))));

  // Tags of the builder against the harness
  // An event still open on either side holds its entry, which is neither
  // ended, finished nor being released.
  emit_next_a :
  assert property (@(posedge clk_i) !rst_ni
      || (emit_next_q == (dut.tag_q + TagWidth'(state != StateIdle))));
  port_tag_a :
  assert property (@(posedge clk_i) !rst_ni || (dut.port_tag_q == event_tag_q));
  finished_held_a :
  assert property (@(posedge clk_i) !rst_ni || ((dut.finished & ~(held_q & ended_q)) == '0));
  release_pending_a :
  assert property (@(posedge clk_i) !rst_ni || !dut.u_release.release_q
      || (held_q[dut.u_release.release_tag_q] && ended_q[dut.u_release.release_tag_q]
          && !dut.finished[dut.u_release.release_tag_q]));
  ended_finished_a :
  assert property (@(posedge clk_i) !rst_ni || ((held_q & ended_q & ~dut.finished
      & ~((NumTags)'(dut.u_release.release_q) << dut.u_release.release_tag_q)) == '0));
  output_event_held_a :
  assert property (@(posedge clk_i) !rst_ni || !in_event_q || (held_q[event_tag_q]
      && !ended_q[event_tag_q] && !dut.finished[event_tag_q]
      && !(dut.u_release.release_q && (dut.u_release.release_tag_q == event_tag_q))));
  input_event_held_a :
  assert property (@(posedge clk_i) !rst_ni || !input_in_event || (held_q[dut.tag_q]
      && !ended_q[dut.tag_q] && !dut.finished[dut.tag_q]
      && !(dut.u_release.release_q && (dut.u_release.release_tag_q == dut.tag_q))));
  closed_held_a :
  assert property (@(posedge clk_i) !rst_ni || ((closed_q & ~held_q) == '0));

  // Columns against the builder
  for (genvar column = 0; column < NUM_COLUMNS; column++) begin : gen_column_check
    logic passed;
    logic [TagWidth-1:0] expected_tag;

    assign passed = (state == StateEnd) || (state == StateReject)
        || ((state == StateColumns) && (CoreColWidth'(column) < dut.column_q));
    assign expected_tag = dut.tag_q + TagWidth'(passed);

    column_item_a :
    assert property (@(posedge clk_i) !rst_ni || !eoc_valid[column]
        || ((eoc_item[column].tag == column_tag_q[column])
            && ((eoc_item[column].kind == ItemRecord) || (eoc_item[column].kind == ItemDone))
            && ((eoc_item[column].kind != ItemRecord)
                || (eoc_item[column].core_row == CoreRowWidth'(eoc_item[column].tag)))));
    column_tag_a :
    assert property (@(posedge clk_i) !rst_ni || dut.skipping[column]
        || (column_tag_q[column] == expected_tag));
    column_skip_a :
    assert property (@(posedge clk_i) !rst_ni || !dut.skipping[column]
        || ((dut.u_skip.oldest_q[column] == column_tag_q[column])
            && ((dut.u_skip.oldest_q[column] + TagWidth'(dut.u_skip.skip_q[column]))
                == expected_tag)));
  end

  // No resync
  resync_idle_a :
  assert property (@(posedge clk_i) !rst_ni || ((dut.u_resync.enable_q == '1)
      && (dut.u_resync.marked_q == '0) && !dut.u_resync.request_q
      && (dut.u_resync.waiting_q == '0) && (dut.u_resync.arrived_q == '0)));
`endif


`ifdef COLUMN_WAIT
  // Column timeout
  // A cycle counts when the builder waits on a column with nothing for it,
  // the tag has closed and the output is not stalled. Stalled cycles and
  // cycles before the close hold the count, and a new column or an item at
  // the head starts it again. The timeout item is due in the first counted
  // cycle after BUILD_TIMEOUT counted ones in which the output queue has room.
  localparam int unsigned WaitCountWidth = BuildTimeoutWidth + 2;
  logic                      waiting;
  logic                      counted;
  logic                      same_wait;
  logic [WaitCountWidth-1:0] waited_before;
  logic                      timeout_sent;
  logic [  CoreColWidth-1:0] wait_column_q;
  logic                      wait_active_q;
  logic [WaitCountWidth-1:0] waited_q;

  assign waiting = dut.building && dut.any_stop && !eoc_valid[dut.stop_column]
      && dut.enabled[dut.stop_column] && !dut.blocked[dut.stop_column];
  assign counted = waiting && closed_q[dut.tag_q] && !(out_valid && !out_ready);
  assign same_wait = wait_active_q && (dut.stop_column == wait_column_q);
  assign waited_before = same_wait ? waited_q : '0;
  assign timeout_sent = dut.push && (dut.push_item.kind == BuildTimeout);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_column_q <= '0;
      wait_active_q <= 1'b0;
      waited_q <= '0;
    end else if (!waiting || timeout_sent) begin
      wait_active_q <= 1'b0;
      waited_q <= '0;
    end else begin
      wait_active_q <= 1'b1;
      wait_column_q <= dut.stop_column;
      waited_q <= waited_before + WaitCountWidth'(counted);
    end
  end

  // With a timeout of 0 the first counted cycle may find the output queue
  // full, so the item can come one counted cycle later.
  logic [WaitCountWidth-1:0] wait_limit;

  assign wait_limit = (timeout_q == '0) ? WaitCountWidth'(1) : WaitCountWidth'(timeout_q);

  timeout_bound_a :
  assert property (@(posedge clk_i) !rst_ni || !waiting || (waited_before <= wait_limit));

  // The exact due cycle
`ifdef WAIT_EXACT
  timeout_not_early_a :
  assert property (@(posedge clk_i) !rst_ni || !timeout_sent
      || (counted && (waited_before >= WaitCountWidth'(timeout_q))));
  timeout_on_time_a :
  assert property (@(posedge clk_i) !rst_ni || !counted || !dut.push_ready
      || (waited_before < WaitCountWidth'(timeout_q)) || timeout_sent);
`endif

  // Strengthening for induction
  // Nothing is pushed while the builder waits, so after one counted cycle the
  // output queue has room.
  wait_count_a :
  assert property (@(posedge clk_i) !rst_ni || !wait_active_q
      || ((dut.column_q == wait_column_q) && (waited_q == WaitCountWidth'(dut.starve_q))));
  wait_fresh_a :
  assert property (@(posedge clk_i) !rst_ni || !dut.building || wait_active_q
      || (dut.starve_q == '0));
  wait_count_range_a :
  assert property (@(posedge clk_i) !rst_ni
      || (WaitCountWidth'(dut.starve_q) < (WaitCountWidth'(timeout_q) + 2'd2)));
  wait_room_a :
  assert property (@(posedge clk_i) !rst_ni || !wait_active_q || (waited_q == '0)
      || !dut.u_output.full_q);
  wait_building_a :
  assert property (@(posedge clk_i) !rst_ni || !wait_active_q || dut.building);
  output_full_flag_a :
  assert property (@(posedge clk_i) !rst_ni
      || (dut.u_output.full_q == (dut.u_output.count_q == 2'd2)));
  output_valid_flag_a :
  assert property (@(posedge clk_i) !rst_ni
      || (dut.u_output.out_valid_q == (dut.u_output.count_q != '0)));
  output_count_range_a :
  assert property (@(posedge clk_i) !rst_ni || (dut.u_output.count_q <= 2'd2));
`endif

`ifdef LIVENESS
  // Timeout progress
  // Every column of a closed tag waits timeout + 1 starved cycles before its
  // timeout item, and the end item is queued one cycle after the last one.
  localparam int unsigned WaitWidth = TIMEOUT_WIDTH + 4;
  logic [WaitWidth-1:0] wait_q;
  logic [WaitWidth-1:0] wait_bound;

  assign wait_bound = WaitWidth'(NUM_COLUMNS * (timeout_q + 1) + 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (in_event_q && closed_q[event_tag_q] && !handed_end) begin
      wait_q <= wait_q + 1'b1;
    end else begin
      wait_q <= '0;
    end
  end

  end_within_bound_a :
  assert property (@(posedge clk_i) !rst_ni || (wait_q <= wait_bound));
`ifdef ORDER_INDUCTION
  // Strengthening for induction
  // Every column costs timeout + 1 waited cycles, so the wait so far is at
  // most the columns passed and the current starve count.
  logic [WaitWidth-1:0] column_cost;
  logic end_queued;

  assign column_cost = WaitWidth'(timeout_q) + 1'b1;
  assign end_queued  = out_valid && (out_item.kind == BuildEnd);

  live_queue_a :
  assert property (@(posedge clk_i) !rst_ni || ((dut.u_output.count_q <= 2'd1)
      && (eoc_valid == '0) && (state != StateEnd)));
  live_starve_a :
  assert property (@(posedge clk_i) !rst_ni || (dut.starve_q <= 16'(timeout_q)));
  live_open_starve_a :
  assert property (@(posedge clk_i) !rst_ni || (state != StateColumns) || closed_q[dut.tag_q]
      || (dut.starve_q == '0));
  live_column_a :
  assert property (@(posedge clk_i) !rst_ni || (state != StateColumns)
      || (dut.column_q < CoreColWidth'(NUM_COLUMNS))
      || ((dut.column_q == CoreColWidth'(NUM_COLUMNS)) && (dut.starve_q == '0)));
  live_wait_a :
  assert property (@(posedge clk_i) !rst_ni || !in_event_q || !closed_q[event_tag_q]
      || (state != StateColumns) || (dut.tag_q != event_tag_q)
      || (wait_q <= ((WaitWidth'(dut.column_q) * column_cost) + WaitWidth'(dut.starve_q))));
  live_end_a :
  assert property (@(posedge clk_i) !rst_ni || !in_event_q || !closed_q[event_tag_q]
      || !end_queued || (wait_q <= ((WaitWidth'(NUM_COLUMNS) * column_cost) + 1'b1)));
`endif
`endif

endmodule
