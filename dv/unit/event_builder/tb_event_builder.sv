// Self-checking test of nd_event_builder against a reference kept in the testbench

module tb_event_builder;

  import nd_pkg::*;

  localparam int NumColumns = 50;
  localparam int EocDepth = 32;
  localparam int Tags = 32;
  localparam int SeqSpan = 1 << TagSeqWidth;
  localparam int WatchdogCycles = 600000;
  localparam int DrainCycles = 40000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1.0 clk = !clk;
  end

  // Device under test
  logic [NumColumns-1:0] eoc_valid;
  nd_chain_item_t [NumColumns-1:0] eoc_item;
  logic [NumColumns-1:0] eoc_pop;
  logic [NumTags-1:0] entry_valid;
  logic [NumTags-1:0] tag_closed;
  nd_trig_entry_t [NumTags-1:0] entries;
  logic emit;
  logic [TagWidth-1:0] emit_tag;
  logic release_valid;
  logic [TagWidth-1:0] release_tag;
  logic marker_pending;
  nd_marker_t marker;
  logic marker_take;
  logic resync_req;
  logic [CoreColWidth-1:0] resync_column;
  logic [TagSeqWidth-1:0] resync_tag;
  logic resync_ack;
  logic [NumColumns-1:0] flushed;
  logic [NumColumns-1:0] column_enable;
  logic [15:0] build_timeout;
  logic [15:0] resync_bound;
  logic out_valid;
  logic out_ready;
  nd_build_item_t out_item;
  logic [2:0] hits_out;
  logic timeout_pulse;
  logic resync_pulse;
  logic stall;
  logic [2:0] late_discard;

  nd_event_builder #(
      .NUM_COLUMNS(NumColumns)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .eoc_valid_i     (eoc_valid),
      .eoc_item_i      (eoc_item),
      .eoc_pop_o       (eoc_pop),
      .entry_valid_i   (entry_valid),
      .tag_closed_i    (tag_closed),
      .entries_i       (entries),
      .emit_o          (emit),
      .emit_tag_o      (emit_tag),
      .release_o       (release_valid),
      .release_tag_o   (release_tag),
      .marker_pending_i(marker_pending),
      .marker_i        (marker),
      .marker_take_o   (marker_take),
      .resync_req_o    (resync_req),
      .resync_column_o (resync_column),
      .resync_tag_o    (resync_tag),
      .resync_ack_i    (resync_ack),
      .flushed_i       (flushed),
      .column_enable_i (column_enable),
      .build_timeout_i (build_timeout),
      .resync_bound_i  (resync_bound),
      .out_valid_o     (out_valid),
      .out_ready_i     (out_ready),
      .out_item_o      (out_item),
      .hits_out_o      (hits_out),
      .timeout_o       (timeout_pulse),
      .resync_o        (resync_pulse),
      .stall_o         (stall),
      .late_discard_o  (late_discard)
  );

  // Case settings
  string case_name;
  int trigger_per_mille;
  int reject_per_mille;
  int ready_percent;
  int close_delay_min;
  int close_delay_max;
  int deliver_delay_max;
  int deliver_percent;
  int record_profile;  // 0 sparse, 1 empty, 2 realistic
  int heavy_column;
  int heavy_count;
  int burst_left;
  int stall_burst_per_mille;
  int stall_left;
  int stall_column;
  bit triggers_on;

  localparam int ProfileSparse = 0;
  localparam int ProfileEmpty = 1;
  localparam int ProfileRealistic = 2;

  // Bookkeeping
  int errors;
  int checks;
  longint cycle;

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic int record_hits(input logic [RegionPixels-1:0][TotWidth-1:0] tot);
    int hits;
    hits = 0;
    for (int pixel = 0; pixel < int'(RegionPixels); pixel++) begin
      if (tot[pixel] != '0) hits++;
    end
    return hits;
  endfunction

  // Trigger unit model
  bit table_valid[Tags];
  bit table_closed[Tags];
  bit table_emitted[Tags];
  nd_trig_entry_t table_entry[Tags];
  int table_seq[Tags];
  longint close_at[Tags];
  int next_seq;
  int close_seq;
  // L1ID counter with ECR, and every trigger's L1ID and outcome in order
  int l1id_count;
  bit ecr_now;
  bit trigger_accepted[$];
  logic [L1idWidth-1:0] trigger_l1id[$];
  int last_accepted_tag;
  longint last_close_at;
  bit pending_valid;
  nd_marker_t pending;
  int last_emitted_seq;
  int building_tag;
  int pending_idle_cycles;

  // Column and end-of-column models
  nd_chain_item_t source[NumColumns][$];
  longint source_ready[NumColumns][$];
  nd_chain_item_t eoc[NumColumns][$];
  bit col_enabled[NumColumns];
  bit col_restart[NumColumns];
  // First sequence number a column gathers after its last resync. The
  // builder passes a disabled column without waiting for closes, so this can
  // lie ahead of them, and the closes before it gather nothing.
  int col_restart_seq[NumColumns];
  int restarts_ahead;
  bit col_stuck[NumColumns];
  longint withhold_until[NumColumns];
  longint last_starve_cycle[NumColumns];

  // Reference per column and tag
  nd_chain_item_t expected[NumColumns][Tags][$];
  bit flux[NumColumns][Tags];
  bit timed_out[NumColumns][Tags];
  bit late_done_popped[NumColumns][Tags];
  bit resynced_after[NumColumns][Tags];
  longint done_delivered_at[NumColumns][Tags];
  bit ended[Tags];

  // Output checker
  bit in_event;
  int event_tag;
  int column_pointer;
  int column_count;
  int next_trigger;
  logic [L1idWidth-1:0] event_l1id;
  int next_event_seq;
  bit last_was_end;
  longint last_header_cycle;

  // Starved cycles per column as the specification counts them
  int starve_count[NumColumns];
  int timeout_snapshot[$][NumColumns];
  longint timeout_cycle[$];

  // Directed wait, counted as the specification counts it
  bit directed_on;
  bit directed_building;
  bit directed_marker_sent;
  int directed_tag;
  int directed_column;
  int directed_waited;
  int directed_count;
  bit directed_passed[NumColumns];
  int directed_due_column[$];
  longint directed_due_cycle[$];

  // Resync service
  int resync_state;
  longint resync_sample_at;
  longint resync_ack_at;
  int resync_sampled_column;
  int resync_sampled_tag;
  bit ack_drive;

  // Flush markers on their way down the links of acked columns. A marker can
  // also come before its ack, which the chip never does, to exercise both
  // orders in the builder.
  int marker_column[$];
  int marker_tag[$];
  longint marker_due[$];
  bit early_marker;
  bit early_plan;
  bit early_allowed;
  int planned_resyncs;
  int planned_early;
  int flushed_columns[$];
  int flushed_tags[$];
  int early_markers;
  int waiting_overlaps;

  // A column waits for its flush marker from the sample of its request to the
  // apply, and the builder must not pass it for the restart tag. From the ack
  // on the builder must not pop it either. A case can hold the markers of
  // acked columns back until several wait.
  localparam longint Never = 64'h4000_0000_0000_0000;
  bit marker_hold;
  bit waiting[NumColumns];
  bit acked[NumColumns];
  int waiting_tag[NumColumns];
  bit unstick_at_ack[NumColumns];
  int case_most_waiting;
  int case_flushed_items;
  longint first_timeout_cycle[NumColumns];
  longint resync_request_cycle[NumColumns];
  int resync_requests[NumColumns];
  int resync_acks[NumColumns];
  longint enable_change_cycle[NumColumns];

  // Totals
  longint popped_hits;
  longint emitted_hits;
  longint hits_out_sum;
  longint late_discard_sum;
  int events_out;
  int records_out;
  int timeouts_out;
  int markers_out;
  int reject_markers_out;
  int pending_markers_out;
  int ecr_markers_out;
  int ecr_first_rejects;
  int ecr_per_mille;
  int releases;
  int case_timeouts;
  int case_resyncs;
  longint header_cycles;
  longint header_records;
  int event_records;
  int header_intervals;
  int case_records;
  int case_events;

  // Stimulus helpers
  function automatic nd_chain_item_t random_record(input int tag);
    nd_chain_item_t item;
    item = '0;
    item.kind = ItemRecord;
    item.tag = TagWidth'(tag);
    item.core_row = CoreRowWidth'($urandom_range(47));
    item.region = RegionIndexWidth'($urandom_range(15));
    for (int pixel = 0; pixel < int'(RegionPixels); pixel++) begin
      item.tot[pixel] = ($urandom_range(1)) ? TotWidth'($urandom_range(15)) : '0;
    end
    if (item.tot == '0) begin
      item.tot[$urandom_range(RegionPixels-1)] = TotWidth'($urandom_range(1, 15));
    end
    item.stamp_low = StampLowWidth'($urandom);
    for (int pixel = 0; pixel < int'(RegionPixels); pixel++) begin
      item.fine[pixel] = FineWidth'($urandom);
    end
    return item;
  endfunction

  function automatic int record_count(input int column, input bit empty_tag);
    if (record_profile == ProfileEmpty || empty_tag) return 0;
    if (column == heavy_column) return heavy_count;
    if (record_profile == ProfileRealistic) return $urandom_range(10);
    return ($urandom_range(1)) ? 0 : $urandom_range(1, 3);
  endfunction

  function automatic void push_done(input int column, input int tag, input longint ready);
    nd_chain_item_t item;
    item = '0;
    item.kind = ItemDone;
    item.tag = TagWidth'(tag);
    source[column].push_back(item);
    source_ready[column].push_back(ready);
  endfunction

  // A tag closes: every live column gathers its records and done marker
  function automatic void close_tag(input int tag);
    bit empty_tag;
    int seq;
    empty_tag = (record_profile == ProfileSparse) && ($urandom_range(4) == 0);
    seq = close_seq;
    table_closed[tag] = 1'b1;
    close_seq++;
    for (int column = 0; column < NumColumns; column++) begin
      longint ready;
      int count;
      if (!col_enabled[column] || col_restart[column] || seq < col_restart_seq[column]) continue;
      ready = cycle + $urandom_range(2, deliver_delay_max);
      count = record_count(column, empty_tag);
      for (int index = 0; index < count; index++) begin
        nd_chain_item_t item;
        item = random_record(tag);
        expected[column][tag].push_back(item);
        source[column].push_back(item);
        source_ready[column].push_back(ready);
      end
      push_done(column, tag, ready);
    end
  endfunction

  function automatic void accept_trigger();
    int tag;
    tag = next_seq % Tags;
    if (table_valid[tag]) begin
      reject_trigger();
      return;
    end
    table_valid[tag] = 1'b1;
    table_closed[tag] = 1'b0;
    table_emitted[tag] = 1'b0;
    table_seq[tag] = next_seq;
    table_entry[tag] = '0;
    table_entry[tag].ext_tag = ExtTagWidth'($urandom);
    table_entry[tag].bcid = BcidWidth'($urandom);
    table_entry[tag].l1id = L1idWidth'(l1id_count);
    trigger_accepted.push_back(1'b1);
    trigger_l1id.push_back(L1idWidth'(l1id_count));
    table_entry[tag].self_trigger = 1'($urandom_range(1));
    table_entry[tag].window_start = StampLowWidth'($urandom);
    close_at[tag] = cycle + $urandom_range(close_delay_min, close_delay_max);
    if (close_at[tag] <= last_close_at) close_at[tag] = last_close_at + 1;
    last_close_at = close_at[tag];
    ended[tag] = 1'b0;
    for (int column = 0; column < NumColumns; column++) begin
      expected[column][tag].delete();
      flux[column][tag] = 1'b0;
      timed_out[column][tag] = 1'b0;
      late_done_popped[column][tag] = 1'b0;
      resynced_after[column][tag] = 1'b0;
      done_delivered_at[column][tag] = -1;
    end
    last_accepted_tag = tag;
    next_seq++;
    l1id_count++;
  endfunction

  // A rejection joins the last entry not yet handed over, otherwise the pending marker
  function automatic void reject_trigger();
    if (last_accepted_tag >= 0 && table_valid[last_accepted_tag]
        && !table_emitted[last_accepted_tag]) begin
      if (table_entry[last_accepted_tag].reject_count == 0) begin
        table_entry[last_accepted_tag].reject_l1id = L1idWidth'(l1id_count);
        if (ecr_now) ecr_first_rejects++;
      end
      table_entry[last_accepted_tag].reject_count++;
    end else if (pending_valid) begin
      pending.count++;
    end else begin
      pending_valid = 1'b1;
      pending.first_l1id = L1idWidth'(l1id_count);
      pending.count = 1;
    end
    trigger_accepted.push_back(1'b0);
    trigger_l1id.push_back(L1idWidth'(l1id_count));
    l1id_count++;
  endfunction

  // The next trigger, in this cycle or later, gets L1ID 0
  function automatic void event_counter_reset();
    l1id_count = 0;
    ecr_now = 1'b1;
  endfunction

  // Output checker
  function automatic void close_columns(input int last_column);
    for (int column = column_pointer; column < last_column; column++) begin
      int emitted;
      emitted = (column == column_pointer) ? column_count : 0;
      if (flux[column][event_tag]) begin
        check(emitted <= expected[column][event_tag].size(), $sformatf(
              "tag %0d column %0d: %0d records out, %0d sent",
              event_tag,
              column,
              emitted,
              expected[column][event_tag].size()
              ));
      end else begin
        check(emitted == expected[column][event_tag].size(), $sformatf(
              "tag %0d column %0d: %0d records out, %0d expected",
              event_tag,
              column,
              emitted,
              expected[column][event_tag].size()
              ));
      end
    end
  endfunction

  // An item of the restart tag beyond a column that still waits for its flush
  // marker means the builder passed that column
  function automatic void check_not_passed(input int first_column, input string what);
    for (int column = 0; column < NumColumns; column++) begin
      if (waiting[column] && column <= first_column
          && waiting_tag[column] == next_event_seq % SeqSpan) begin
        fail($sformatf(
             "%s of tag %0d while column %0d waits for its flush marker", what, event_tag, column));
      end
    end
  endfunction

  function automatic void check_output(input nd_build_item_t item);
    case (item.kind)
      BuildHeader: begin
        int tag;
        tag = next_event_seq % Tags;
        check(!in_event, "header inside an event");
        check(table_valid[tag] && table_seq[tag] == next_event_seq, $sformatf(
              "header for tag %0d without its entry", tag));
        check(
            item.entry.ext_tag == table_entry[tag].ext_tag
              && item.entry.bcid == table_entry[tag].bcid
              && item.entry.l1id == table_entry[tag].l1id
              && item.entry.self_trigger == table_entry[tag].self_trigger
              && item.entry.window_start == table_entry[tag].window_start,
            $sformatf("header fields of tag %0d", tag));
        if (next_trigger >= trigger_l1id.size()) begin
          fail($sformatf("header l1id %0d after the last trigger", item.entry.l1id));
        end else begin
          check(trigger_accepted[next_trigger] && item.entry.l1id == trigger_l1id[next_trigger],
                $sformatf(
                "header l1id %0d, expected %s trigger of l1id %0d",
                item.entry.l1id,
                trigger_accepted[next_trigger] ? "the accepted" : "the rejected",
                trigger_l1id[next_trigger]
                ));
        end
        next_trigger++;
        event_l1id = item.entry.l1id;
        if (last_header_cycle >= 0) begin
          header_cycles += cycle - last_header_cycle;
          header_records += event_records;
          header_intervals++;
        end
        event_records = 0;
        last_header_cycle = cycle;
        in_event = 1'b1;
        event_tag = tag;
        column_pointer = 0;
        column_count = 0;
        last_was_end = 1'b0;
      end

      BuildRecord: begin
        int column;
        column = int'(item.column);
        check(in_event, "record outside an event");
        check_not_passed(column - 1, $sformatf("record of column %0d", column));
        if (column < column_pointer) begin
          fail($sformatf(
               "tag %0d: record of column %0d after column %0d", event_tag, column, column_pointer
               ));
          return;
        end
        if (column > column_pointer) begin
          close_columns(column);
          column_pointer = column;
          column_count   = 0;
        end
        if (column_count >= expected[column][event_tag].size()) begin
          fail($sformatf("tag %0d column %0d: extra record", event_tag, column));
        end else begin
          nd_chain_item_t sent;
          sent = expected[column][event_tag][column_count];
          check(
              sent.core_row == item.core_row && sent.region == item.region && sent.tot == item.tot
              && sent.stamp_low == item.stamp_low && sent.fine == item.fine,
              $sformatf("tag %0d column %0d record %0d differs", event_tag, column, column_count));
        end
        column_count++;
        emitted_hits += record_hits(item.tot);
        records_out++;
        case_records++;
        event_records++;
        last_was_end = 1'b0;
      end

      BuildTimeout: begin
        int column;
        int starved;
        longint decided;
        column = int'(item.column);
        check(in_event, "timeout outside an event");
        check_not_passed(column, $sformatf("timeout of column %0d", column));
        check(column >= column_pointer, $sformatf(
              "tag %0d: timeout of column %0d after %0d", event_tag, column, column_pointer));
        check(timeout_cycle.size() != 0, "timeout item without a timeout pulse");
        if (column < column_pointer || timeout_cycle.size() == 0) return;
        starved = timeout_snapshot[0][column];
        decided = timeout_cycle[0];
        void'(timeout_snapshot.pop_front());
        void'(timeout_cycle.pop_front());
        if (directed_on) begin
          bit due;
          string due_text;
          due = (directed_due_cycle.size() != 0);
          due_text = "none";
          if (due) begin
            due_text =
                $sformatf("column %0d in cycle %0d", directed_due_column[0], directed_due_cycle[0]);
          end
          check(due && directed_due_column[0] == column && directed_due_cycle[0] == decided,
                $sformatf(
                "tag %0d column %0d timed out in cycle %0d, due %s",
                event_tag,
                column,
                decided,
                due_text
                ));
          if (due) begin
            void'(directed_due_column.pop_front());
            void'(directed_due_cycle.pop_front());
          end
        end
        check(starved >= int'(build_timeout) - 1 && starved <= int'(build_timeout) + 3, $sformatf(
              "tag %0d column %0d timed out after %0d starved cycles, limit %0d",
              event_tag,
              column,
              starved,
              build_timeout
              ));
        check(last_starve_cycle[column] >= decided - longint'(build_timeout) - 20, $sformatf(
              "tag %0d column %0d timed out but was never starved", event_tag, column));
        check(
            done_delivered_at[column][event_tag] < 0
              || done_delivered_at[column][event_tag] >= decided - 3,
            $sformatf(
            "tag %0d column %0d timed out with its done marker delivered", event_tag, column));
        close_columns(column);
        if (column > column_pointer) column_count = 0;
        check(column_count <= expected[column][event_tag].size(), "timeout after extra records");
        timed_out[column][event_tag] = 1'b1;
        if (first_timeout_cycle[column] < 0) first_timeout_cycle[column] = decided;
        column_pointer = column + 1;
        column_count   = 0;
        timeouts_out++;
        case_timeouts++;
        last_was_end = 1'b0;
      end

      BuildEnd: begin
        check(in_event, "end outside an event");
        check_not_passed(NumColumns - 1, "end");
        close_columns(NumColumns);
        in_event = 1'b0;
        ended[event_tag] = 1'b1;
        next_event_seq++;
        events_out++;
        case_events++;
        last_was_end = 1'b1;
      end

      BuildMarker: begin
        int first_trigger;
        first_trigger = next_trigger;
        check(!in_event, "marker inside an event");
        check(item.marker.count != 0, "empty marker");
        if (next_trigger >= trigger_l1id.size()) begin
          fail($sformatf("marker from l1id %0d after the last trigger", item.marker.first_l1id));
        end else begin
          check(
              !trigger_accepted[next_trigger]
                && item.marker.first_l1id == trigger_l1id[next_trigger],
              $sformatf(
              "marker from l1id %0d, expected %s trigger of l1id %0d",
              item.marker.first_l1id,
              trigger_accepted[next_trigger] ? "the accepted" : "the rejected",
              trigger_l1id[next_trigger]
              ));
        end
        for (int index = 0; index < int'(item.marker.count); index++) begin
          if (next_trigger < trigger_l1id.size() && trigger_accepted[next_trigger]) begin
            fail($sformatf(
                 "marker from l1id %0d counts the accepted trigger of l1id %0d",
                 item.marker.first_l1id,
                 trigger_l1id[next_trigger]
                 ));
          end
          next_trigger++;
        end
        markers_out++;
        if (last_was_end) begin
          reject_markers_out++;
          if (first_trigger < trigger_l1id.size()
              && trigger_l1id[first_trigger] != event_l1id + 1'b1) begin
            ecr_markers_out++;
          end
        end else begin
          pending_markers_out++;
        end
        last_was_end = 1'b0;
      end

      default: fail($sformatf("unknown item kind %0d", item.kind));
    endcase
  endfunction

  // Resync applied: flush the column and restart it at the tag it was given
  function automatic void apply_resync(input int column, input int tag);
    int restart_seq;
    col_stuck[column] = 1'b0;
    withhold_until[column] = 0;
    case_flushed_items += eoc[column].size();
    eoc[column].delete();
    source[column].delete();
    source_ready[column].delete();
    for (int other = 0; other < Tags; other++) begin
      resynced_after[column][other] = 1'b1;
    end
    // The restart goes out as a sequence number, the tag with two lap bits
    if (tag == ((last_emitted_seq % SeqSpan) + SeqSpan) % SeqSpan && last_emitted_seq >= 0) begin
      restart_seq = last_emitted_seq;
    end else if (tag == (last_emitted_seq + 1) % SeqSpan) begin
      restart_seq = last_emitted_seq + 1;
    end else begin
      fail($sformatf(
           "column %0d restarted at tag %0d, builder is at sequence %0d",
           column,
           tag,
           last_emitted_seq
           ));
      restart_seq = last_emitted_seq + 1;
    end
    flux[column][restart_seq%Tags] = 1'b1;
    col_restart_seq[column] = restart_seq;
    if (col_enabled[column] && restart_seq > close_seq) restarts_ahead++;
    if (col_enabled[column]) begin
      col_restart[column] = 1'b0;
    end
    for (int seq = restart_seq; seq < close_seq; seq++) begin
      if (seq != restart_seq) expected[column][seq%Tags].delete();
      if (col_enabled[column]) push_done(column, seq % Tags, cycle + 4);
    end
    for (int other = 0; other < NumColumns; other++) begin
      if (other >= column) starve_count[other] = 0;
    end
    resync_acks[column]++;
    case_resyncs++;
  endfunction

  // Checks and models on the rising edge
  always @(posedge clk) begin
    if (rst_n) begin
      int lowest_current;
      cycle++;
      if (cycle > WatchdogCycles) begin
        fail("watchdog");
        $display("TEST FAILED: %0d errors", errors);
        $finish;
      end

      // Starved cycles
      if (timeout_pulse) begin
        timeout_snapshot.push_back(starve_count);
        timeout_cycle.push_back(cycle - 1);
        for (int column = 0; column < NumColumns; column++) starve_count[column] = 0;
      end
      for (int column = 0; column < NumColumns; column++) begin
        if (col_stuck[column] || withhold_until[column] > cycle) last_starve_cycle[column] = cycle;
        if (!eoc_valid[column] && !stall && building_tag >= 0 && tag_closed[building_tag]) begin
          starve_count[column]++;
        end
      end

      // Pops
      lowest_current = NumColumns;
      for (int column = 0; column < NumColumns; column++) begin
        if (eoc_pop[column]) begin
          nd_chain_item_t item;
          if (eoc[column].size() == 0) begin
            fail($sformatf("pop of empty column %0d", column));
            continue;
          end
          check(!acked[column], $sformatf(
                "pop of column %0d, which waits for its flush marker", column));
          item = eoc[column].pop_front();
          if (item.kind == ItemRecord) popped_hits += record_hits(item.tot);
          if (item.kind == ItemDone) late_done_popped[column][item.tag] = 1'b1;
          // Stall downstream just as the builder reaches the starved column
          if (item.kind == ItemDone && int'(item.tag) == building_tag && column == stall_column
              && stall_left == 0) begin
            stall_left = 30;
          end
          if (int'(item.tag) == building_tag && lowest_current == NumColumns) begin
            lowest_current = column;
          end
          starve_count[column] = 0;
        end
      end
      for (int column = lowest_current; column < NumColumns; column++) starve_count[column] = 0;

      // Directed wait
      // Columns are passed in order as their done markers reach the head, and
      // the builder waits on the first column with nothing. The count starts
      // at 0 at a column just reached and counts that cycle too. The token is
      // due in the counted cycle after build_timeout counted ones.
      if (directed_building) begin
        int waited;
        waited = NumColumns;
        for (int column = 0; column < NumColumns; column++) begin
          if (directed_passed[column]) continue;
          if (eoc_valid[column] && eoc_item[column].kind == ItemDone
              && int'(eoc_item[column].tag) == directed_tag) begin
            check(eoc_pop[column], $sformatf(
                  "tag %0d column %0d: done marker at the head not taken", directed_tag, column));
            directed_passed[column] = 1'b1;
            continue;
          end
          waited = column;
          break;
        end
        if (waited != directed_waited) begin
          directed_waited = waited;
          directed_count  = 0;
        end
        if (waited == NumColumns) begin
          directed_building = 1'b0;
        end else if (eoc_valid[waited]) begin
          directed_count = 0;
        end else if (tag_closed[directed_tag] && !(out_valid && !out_ready)) begin
          if (directed_count >= int'(build_timeout)) begin
            directed_due_column.push_back(waited);
            directed_due_cycle.push_back(cycle);
            directed_passed[waited] = 1'b1;
          end else begin
            directed_count++;
          end
        end

        // Done marker into the cycle in which the column's token is due
        if (waited == directed_column && directed_count == int'(build_timeout)
            && !directed_marker_sent) begin
          nd_chain_item_t item;
          item = source[waited].pop_front();
          void'(source_ready[waited].pop_front());
          check(item.kind == ItemDone && int'(item.tag) == directed_tag, "directed column queue");
          eoc[waited].push_back(item);
          done_delivered_at[waited][directed_tag] = cycle;
          withhold_until[waited] = 0;
          directed_marker_sent = 1'b1;
        end
      end

      // Output
      if (out_valid && out_ready) check_output(out_item);
      hits_out_sum += hits_out;
      late_discard_sum += late_discard;

      // Handshakes with the trigger unit
      if (emit) begin
        check(table_valid[emit_tag] && !table_emitted[emit_tag], $sformatf(
              "emit of tag %0d not waiting", emit_tag));
        table_emitted[emit_tag] = 1'b1;
        last_emitted_seq = table_seq[emit_tag];
        building_tag = int'(emit_tag);
        if (directed_on && int'(emit_tag) == directed_tag) directed_building = 1'b1;
        for (int column = 0; column < NumColumns; column++) starve_count[column] = 0;
      end
      if (marker_take) begin
        check(pending_valid, "take without a pending marker");
        pending_valid = 1'b0;
      end
      if (release_valid) begin
        int tag;
        tag = int'(release_tag);
        check(table_valid[tag], $sformatf("release of free tag %0d", tag));
        check(ended[tag], $sformatf("release of tag %0d before its end item", tag));
        for (int column = 0; column < NumColumns; column++) begin
          if (timed_out[column][tag]) begin
            check(late_done_popped[column][tag] || resynced_after[column][tag], $sformatf(
                  "release of tag %0d before the late done of column %0d", tag, column));
          end
        end
        table_valid[tag]  = 1'b0;
        table_closed[tag] = 1'b0;
        releases++;
      end

      // Resync service
      if (resync_req && resync_state == 0) begin
        int column;
        column = int'(resync_column);
        resync_state = 1;
        resync_sample_at = cycle + $urandom_range(3, 20);
        resync_ack_at = resync_sample_at + $urandom_range(2, 12);
        resync_requests[column]++;
        resync_request_cycle[column] = cycle;
      end
      if (resync_state == 1 && cycle == resync_sample_at) begin
        resync_sampled_column = int'(resync_column);
        resync_sampled_tag = int'(resync_tag);
        resync_state = 2;
        planned_resyncs++;
        early_plan = early_allowed && (planned_resyncs % 3 == 0);
        if (early_plan) planned_early++;
        waiting[resync_sampled_column] = 1'b1;
        waiting_tag[resync_sampled_column] = resync_sampled_tag;
      end
      if (ack_drive) begin
        check(
            resync_req && int'(resync_column) == resync_sampled_column
              && int'(resync_tag) == resync_sampled_tag,
            "resync request changed before its ack");
        if (early_marker) begin
          early_marker = 1'b0;
        end else begin
          marker_column.push_back(resync_sampled_column);
          marker_tag.push_back(resync_sampled_tag);
          if (marker_hold) begin
            marker_due.push_back(Never);
          end else begin
            marker_due.push_back(cycle + (($urandom_range(3) == 0) ? $urandom_range(20, 60
                                 ) : $urandom_range(0, 8)));
          end
          acked[resync_sampled_column] = 1'b1;
          if (unstick_at_ack[resync_sampled_column]) col_stuck[resync_sampled_column] = 1'b0;
        end
        resync_state = 0;
      end
      while (flushed_columns.size() != 0) begin
        int column;
        column = flushed_columns.pop_front();
        waiting[column] = 1'b0;
        acked[column] = 1'b0;
        apply_resync(column, flushed_tags.pop_front());
      end
      if (marker_column.size() > 1) waiting_overlaps++;
      begin
        int count;
        count = 0;
        for (int column = 0; column < NumColumns; column++) count += acked[column];
        if (count > case_most_waiting) case_most_waiting = count;
      end

      // Triggers, rejections and closes
      ecr_now = 1'b0;
      if (triggers_on) begin
        if ($urandom_range(999) < ecr_per_mille) event_counter_reset();
        if (burst_left > 0) begin
          if ($urandom_range(1) == 0) begin
            accept_trigger();
            burst_left--;
          end
        end else if ($urandom_range(999) < trigger_per_mille) begin
          accept_trigger();
        end
        if ($urandom_range(999) < reject_per_mille) reject_trigger();
      end
      if (close_seq < next_seq) begin
        int tag;
        tag = close_seq % Tags;
        if (cycle >= close_at[tag]) close_tag(tag);
      end

      // A pending marker goes out soon once nothing is left to build
      begin
        bit busy;
        busy = 1'b0;
        for (int tag = 0; tag < Tags; tag++) begin
          if (table_valid[tag] && !ended[tag]) busy = 1'b1;
        end
        if (pending_valid && !busy && !in_event && !stall) pending_idle_cycles++;
        else pending_idle_cycles = 0;
        check(pending_idle_cycles < 16, "pending marker not taken while idle");
      end
    end
  end

  // Drive inputs on the falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      // Deliveries into the end-of-column buffers
      for (int column = 0; column < NumColumns; column++) begin
        bit live;
        live = col_enabled[column] && !col_restart[column] && !col_stuck[column]
            && withhold_until[column] <= cycle;
        if (live && source[column].size() != 0 && source_ready[column][0] <= cycle
            && eoc[column].size() < EocDepth && $urandom_range(
                99
            ) < deliver_percent) begin
          nd_chain_item_t item;
          item = source[column].pop_front();
          void'(source_ready[column].pop_front());
          if (item.kind == ItemDone) done_delivered_at[column][item.tag] = cycle;
          eoc[column].push_back(item);
        end
      end

      resync_ack <= 1'b0;
      ack_drive = 1'b0;
      if (resync_state == 2 && cycle + 1 >= resync_ack_at) begin
        resync_ack <= 1'b1;
        ack_drive = 1'b1;
      end

      flushed <= '0;
      flushed_columns.delete();
      flushed_tags.delete();
      if (resync_state == 2 && early_plan && !ack_drive) begin
        early_plan   = 1'b0;
        early_marker = 1'b1;
        early_markers++;
        flushed_columns.push_back(resync_sampled_column);
        flushed_tags.push_back(resync_sampled_tag);
        flushed[resync_sampled_column] <= 1'b1;
      end else begin
        // every marker that is due comes in, each on its own link
        for (int index = marker_column.size() - 1; index >= 0; index--) begin
          if (marker_due[index] <= cycle) begin
            flushed_columns.push_front(marker_column[index]);
            flushed_tags.push_front(marker_tag[index]);
            flushed[marker_column[index]] <= 1'b1;
            marker_column.delete(index);
            marker_tag.delete(index);
            marker_due.delete(index);
          end
        end
      end
      // Long downstream stalls, so that some fall inside a starved wait
      if (stall_left == 0 && $urandom_range(999) < stall_burst_per_mille) begin
        stall_left = $urandom_range(20, 120);
      end
      if (stall_left > 0) begin
        stall_left--;
        out_ready <= 1'b0;
      end else begin
        out_ready <= ($urandom_range(99) < ready_percent);
      end
    end

    for (int column = 0; column < NumColumns; column++) begin
      eoc_valid[column] <= (eoc[column].size() != 0);
      eoc_item[column] <= (eoc[column].size() != 0) ? eoc[column][0] : '0;
      column_enable[column] <= col_enabled[column];
    end
    for (int tag = 0; tag < Tags; tag++) begin
      entry_valid[tag] <= table_valid[tag];
      tag_closed[tag] <= table_valid[tag] && table_closed[tag];
      entries[tag] <= table_entry[tag];
    end
    marker_pending <= pending_valid;
    marker <= pending;
  end

  // Case control
  task automatic set_defaults();
    trigger_per_mille = 8;
    reject_per_mille = 4;
    ecr_per_mille = 3;
    ready_percent = 70;
    close_delay_min = 20;
    close_delay_max = 60;
    deliver_delay_max = 20;
    deliver_percent = 80;
    record_profile = ProfileSparse;
    heavy_column = -1;
    heavy_count = 0;
    burst_left = 0;
    stall_burst_per_mille = 0;
    stall_column = -1;
    build_timeout = 16'd4095;
    resync_bound = 16'd1024;
    case_timeouts = 0;
    case_resyncs = 0;
    case_records = 0;
    case_events = 0;
    case_most_waiting = 0;
    case_flushed_items = 0;
  endtask

  task automatic run_cycles(input int count);
    triggers_on = 1'b1;
    repeat (count) @(negedge clk);
    triggers_on = 1'b0;
  endtask

  // Wait until every entry is released and every item has left
  task automatic drain();
    int waited;
    triggers_on = 1'b0;
    waited = 0;
    forever begin
      bit busy;
      @(negedge clk);
      busy = pending_valid || out_valid || in_event || resync_state != 0
          || marker_column.size() != 0 || early_marker;
      for (int tag = 0; tag < Tags; tag++) busy = busy || table_valid[tag];
      if (!busy) break;
      waited++;
      if (waited > DrainCycles) begin
        fail($sformatf("case %s did not drain", case_name));
        break;
      end
    end
    $display("case %s: events %0d, records %0d, timeouts %0d, resyncs %0d", case_name, case_events,
             case_records, case_timeouts, case_resyncs);
  endtask

  task automatic start_case(input string name);
    set_defaults();
    case_name = name;
  endtask

  // One event whose column gets its done marker in the cycle its token is
  // due, followed by an empty column that must get its own full wait
  task automatic due_marker(input int timeout, input int column);
    int tag;
    start_case($sformatf("due_marker_%0d", timeout));
    build_timeout = 16'(timeout);
    record_profile = ProfileEmpty;
    ready_percent = 100;
    deliver_percent = 100;
    deliver_delay_max = 2;
    trigger_per_mille = 0;
    reject_per_mille = 0;
    repeat (4) @(negedge clk);

    tag = next_seq % Tags;
    directed_tag = tag;
    directed_column = column;
    directed_waited = -1;
    directed_count = 0;
    directed_marker_sent = 1'b0;
    directed_due_column.delete();
    directed_due_cycle.delete();
    for (int index = 0; index < NumColumns; index++) directed_passed[index] = 1'b0;
    withhold_until[column] = cycle + 1000000;
    withhold_until[column+1] = cycle + 4 * timeout + 400;
    directed_on = 1'b1;
    accept_trigger();
    drain();

    check(directed_marker_sent, $sformatf("column %0d never reached its due cycle", column));
    check(!timed_out[column][tag], $sformatf(
          "column %0d timed out though its done marker came in its due cycle", column));
    check(timed_out[column+1][tag], $sformatf("empty column %0d did not time out", column + 1));
    check(directed_due_cycle.size() == 0, $sformatf(
          "%0d timeouts due but not written", directed_due_cycle.size()));
    check(case_timeouts == 1, $sformatf("%0d timeouts, expected 1", case_timeouts));
    directed_on = 1'b0;
    directed_building = 1'b0;
    withhold_until[column] = 0;
    withhold_until[column+1] = 0;
  endtask

  // Let the held flush markers in: 0 in ack order, 1 in reverse order, 2 all
  // in one cycle
  task automatic release_markers(input int order);
    int count;
    count = marker_column.size();
    for (int index = 0; index < count; index++) begin
      case (order)
        0: marker_due[index] = cycle + 1 + 7 * index;
        1: marker_due[index] = cycle + 1 + 7 * (count - 1 - index);
        default: marker_due[index] = cycle + 1;
      endcase
    end
    marker_hold = 1'b0;
  endtask

  // Several columns lose their tokens together, time out and are resynced
  // after the bound. Their markers are held until all of them wait, while
  // the stale items of each column reach its buffer after the ack, and then
  // come in in the given order.
  task automatic waiting_stuck(input string name, input int columns[$], input int order);
    int waited;
    int acks[$];
    start_case(name);
    build_timeout = 16'd50;
    resync_bound = 16'd6;
    close_delay_min = 60;
    close_delay_max = 150;
    trigger_per_mille = 12;
    early_allowed = 1'b0;
    run_cycles(300);
    foreach (columns[index]) acks.push_back(resync_acks[columns[index]]);
    marker_hold = 1'b1;
    foreach (columns[index]) begin
      col_stuck[columns[index]] = 1'b1;
      unstick_at_ack[columns[index]] = 1'b1;
    end
    waited = 0;
    while (marker_column.size() < columns.size() && waited < 10000) begin
      run_cycles(1);
      waited++;
    end
    check(marker_column.size() == columns.size(), $sformatf(
          "%s: %0d of %0d columns waited for their markers at once",
          name,
          marker_column.size(),
          columns.size()
          ));
    run_cycles(200);
    release_markers(order);
    run_cycles(1000);
    drain();
    check(case_most_waiting >= columns.size(), $sformatf(
          "%s: at most %0d columns waited at once", name, case_most_waiting));
    check(case_flushed_items > 0, $sformatf("%s: no item in a buffer at its marker", name));
    $display("%s: %0d columns waited at once, %0d items dropped by markers", name,
             case_most_waiting, case_flushed_items);
    foreach (columns[index]) begin
      check(resync_acks[columns[index]] == acks[index] + 1, $sformatf(
            "%s: column %0d resynced %0d times",
            name,
            columns[index],
            resync_acks[columns[index]] - acks[index]
            ));
      unstick_at_ack[columns[index]] = 1'b0;
    end
    early_allowed = 1'b1;
  endtask

  // Several columns are disabled in one cycle and enabled again in one
  // cycle, with the markers of each group held until all of its columns wait
  task automatic waiting_disable(input string name, input int columns[$], input int order_off,
                                 input int order_on);
    int waited;
    int acks[$];
    start_case(name);
    trigger_per_mille = 12;
    early_allowed = 1'b0;
    run_cycles(300);
    foreach (columns[index]) acks.push_back(resync_acks[columns[index]]);
    for (int phase = 0; phase < 2; phase++) begin
      marker_hold = 1'b1;
      foreach (columns[index]) begin
        col_enabled[columns[index]] = (phase == 1);
        col_restart[columns[index]] = (phase == 1);
        enable_change_cycle[columns[index]] = cycle;
      end
      waited = 0;
      while (marker_column.size() < columns.size() && waited < 4000) begin
        run_cycles(1);
        waited++;
      end
      check(marker_column.size() == columns.size(), $sformatf(
            "%s: %0d of %0d columns waited for their markers at once",
            name,
            marker_column.size(),
            columns.size()
            ));
      run_cycles(200);
      release_markers((phase == 0) ? order_off : order_on);
      run_cycles(1000);
    end
    drain();
    check(case_most_waiting >= columns.size(), $sformatf(
          "%s: at most %0d columns waited at once", name, case_most_waiting));
    foreach (columns[index]) begin
      check(resync_acks[columns[index]] == acks[index] + 2, $sformatf(
            "%s: column %0d resynced %0d times",
            name,
            columns[index],
            resync_acks[columns[index]] - acks[index]
            ));
    end
    check(case_timeouts == 0, $sformatf("%s: %0d timeouts", name, case_timeouts));
    $display("%s: %0d columns waited at once, %0d items dropped by markers", name,
             case_most_waiting, case_flushed_items);
    early_allowed = 1'b1;
  endtask

  initial begin
    int  column;
    int  probe;
    int  probe_events;
    int  restarts_before;
    real cycles_per_event;
    real records_per_event;

    errors = 0;
    checks = 0;
    cycle = 0;
    rst_n = 1'b0;
    triggers_on = 1'b0;
    set_defaults();
    resync_ack = 1'b0;
    flushed = '0;
    early_marker = 1'b0;
    early_plan = 1'b0;
    early_allowed = 1'b1;
    marker_hold = 1'b0;
    planned_resyncs = 0;
    planned_early = 0;
    early_markers = 0;
    waiting_overlaps = 0;
    out_ready = 1'b0;
    ack_drive = 1'b0;
    next_seq = 0;
    close_seq = 0;
    l1id_count = 0;
    ecr_now = 1'b0;
    ecr_markers_out = 0;
    ecr_first_rejects = 0;
    event_l1id = '0;
    last_accepted_tag = -1;
    last_close_at = 0;
    restarts_ahead = 0;
    pending_valid = 1'b0;
    pending = '0;
    last_emitted_seq = -1;
    building_tag = -1;
    pending_idle_cycles = 0;
    in_event = 1'b0;
    next_trigger = 0;
    next_event_seq = 0;
    last_was_end = 1'b0;
    last_header_cycle = -1;
    resync_state = 0;
    stall_left = 0;
    directed_on = 1'b0;
    directed_building = 1'b0;
    for (int tag = 0; tag < Tags; tag++) begin
      table_valid[tag] = 1'b0;
      table_closed[tag] = 1'b0;
      table_emitted[tag] = 1'b0;
      table_entry[tag] = '0;
      ended[tag] = 1'b0;
    end
    for (int index = 0; index < NumColumns; index++) begin
      col_enabled[index] = 1'b1;
      col_restart[index] = 1'b0;
      col_restart_seq[index] = 0;
      col_stuck[index] = 1'b0;
      withhold_until[index] = 0;
      last_starve_cycle[index] = -1000000;
      starve_count[index] = 0;
      first_timeout_cycle[index] = -1;
      resync_request_cycle[index] = -1;
      resync_requests[index] = 0;
      resync_acks[index] = 0;
      enable_change_cycle[index] = -1;
      waiting[index] = 1'b0;
      acked[index] = 1'b0;
      unstick_at_ack[index] = 1'b0;
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Sparse random traffic with rejections and backpressure
    start_case("random");
    run_cycles(12000);
    drain();
    check(case_timeouts == 0, "timeouts without starvation");

    // Pending marker while idle, then before the next event
    start_case("markers");
    repeat (50) @(negedge clk);
    reject_trigger();
    reject_trigger();
    repeat (30) @(negedge clk);
    reject_trigger();
    accept_trigger();
    close_delay_min = 300;
    close_delay_max = 300;
    accept_trigger();
    accept_trigger();
    reject_trigger();
    reject_trigger();
    reject_trigger();
    drain();

    // ECRs between events and their rejections, and before a pending marker
    start_case("ecr markers");
    close_delay_min = 200;
    close_delay_max = 200;
    repeat (20) @(negedge clk);
    accept_trigger();
    event_counter_reset();
    reject_trigger();
    reject_trigger();
    accept_trigger();
    repeat (5) @(negedge clk);
    event_counter_reset();
    repeat (5) @(negedge clk);
    reject_trigger();
    accept_trigger();
    reject_trigger();
    event_counter_reset();
    reject_trigger();
    accept_trigger();
    drain();
    event_counter_reset();
    reject_trigger();
    reject_trigger();
    drain();

    // Tags with no records anywhere
    start_case("empty");
    record_profile = ProfileEmpty;
    trigger_per_mille = 40;
    run_cycles(4000);
    drain();

    // One column with most of the data
    start_case("heavy");
    heavy_column = 17;
    heavy_count = 60;
    trigger_per_mille = 10;
    run_cycles(8000);
    drain();

    // A column held back past the timeout, then delivering late
    start_case("withhold");
    build_timeout = 16'd50;
    trigger_per_mille = 12;
    heavy_column = 23;
    stall_column = 22;
    close_delay_min = 60;
    close_delay_max = 150;
    stall_burst_per_mille = 30;
    heavy_count = 4;
    run_cycles(500);
    drain();
    withhold_until[23] = cycle + 1500;
    run_cycles(3000);
    drain();
    check(case_timeouts > 0, "withheld column gave no timeout");
    check(case_resyncs == 0, "withheld column was resynced");

    // A column that loses its token: timeouts, then a resync after the bound
    start_case("stuck");
    build_timeout = 16'd50;
    resync_bound = 16'd6;
    stall_column = 30;
    close_delay_min = 60;
    close_delay_max = 150;
    stall_burst_per_mille = 30;
    trigger_per_mille = 12;
    first_timeout_cycle[31] = -1;
    run_cycles(500);
    col_stuck[31] = 1'b1;
    run_cycles(2500);
    drain();
    check(case_timeouts > 0, "stuck column gave no timeout");
    check(resync_acks[31] == 1, $sformatf("stuck column resynced %0d times", resync_acks[31]));
    if (first_timeout_cycle[31] >= 0 && resync_request_cycle[31] >= 0) begin
      longint owed;
      owed = resync_request_cycle[31] - first_timeout_cycle[31];
      check(owed >= 64 * (6 - 1) && owed <= 64 * (6 + 1) + 40, $sformatf(
            "stuck column resync requested after %0d cycles owed, bound %0d", owed, 6 * 64));
    end

    // Disable a column in mid-traffic, then enable it again
    start_case("disable");
    trigger_per_mille = 12;
    ready_percent = 60;
    run_cycles(600);
    probe = resync_requests[12];
    col_enabled[12] = 1'b0;
    enable_change_cycle[12] = cycle;
    probe_events = events_out;
    run_cycles(2000);
    check(resync_requests[12] == probe + 1, "disable gave no resync");
    check(events_out - probe_events >= 10, $sformatf(
          "%0d events while column 12 was disabled", events_out - probe_events));
    col_enabled[12] = 1'b1;
    col_restart[12] = 1'b1;
    run_cycles(2000);
    check(resync_requests[12] == probe + 2, "enable gave no resync");
    drain();
    check(case_timeouts == 0, "timeouts in the disable case");

    // Column 0 enabled again while the builder, past it, waits on column 1 for
    // a tag that has not closed: the restart lies ahead of the closes
    start_case("enable below the builder");
    trigger_per_mille = 15;
    close_delay_min = 150;
    close_delay_max = 300;
    record_profile = ProfileEmpty;
    ready_percent = 100;
    run_cycles(300);
    probe = resync_requests[0];
    restarts_before = restarts_ahead;
    for (int round = 0; round < 6; round++) begin
      col_enabled[0] = 1'b0;
      enable_change_cycle[0] = cycle;
      run_cycles($urandom_range(300, 600));
      col_enabled[0] = 1'b1;
      col_restart[0] = 1'b1;
      enable_change_cycle[0] = cycle;
      run_cycles($urandom_range(300, 600));
    end
    drain();
    check(resync_requests[0] == probe + 12, $sformatf(
          "column 0 resynced %0d times for 12 enable changes", resync_requests[0] - probe));
    check(restarts_ahead > restarts_before, "no restart ahead of the closes");
    check(case_timeouts == 0, "timeouts in the enable below the builder case");
    $display("enable below the builder: %0d restarts ahead of the closes",
             restarts_ahead - restarts_before);

    // Done markers in the cycle the timeout is due
    due_marker(40, 10);
    due_marker(1, 0);

    // Several columns wait for their flush markers at once
    waiting_stuck("waiting_two_in_order", '{5, 20}, 0);
    waiting_stuck("waiting_two_reversed", '{6, 44}, 1);
    waiting_stuck("waiting_three_one_cycle", '{2, 25, 47}, 2);
    waiting_stuck("waiting_four_reversed", '{0, 13, 31, 49}, 1);
    waiting_disable("waiting_disable", '{8, 30, 41}, 1, 0);

    // Realistic load, no backpressure: builder cycles per event
    start_case("load");
    record_profile = ProfileRealistic;
    ready_percent = 100;
    deliver_percent = 100;
    deliver_delay_max = 2;
    close_delay_min = 16;
    close_delay_max = 16;
    trigger_per_mille = 0;
    reject_per_mille = 0;
    burst_left = 24;
    last_header_cycle = -1;
    header_cycles = 0;
    header_records = 0;
    header_intervals = 0;
    run_cycles(200);
    drain();
    cycles_per_event  = real'(header_cycles) / real'(header_intervals);
    records_per_event = real'(header_records) / real'(header_intervals);
    $display("load: %.1f records per event, %.1f cycles per event", records_per_event,
             cycles_per_event);
    check(case_events >= 20, "load case built too few events");
    check(cycles_per_event <= records_per_event + 3.0,
          "builder takes more than one cycle per record");

    // Totals
    repeat (10) @(negedge clk);
    check(next_trigger == trigger_l1id.size(), $sformatf(
          "markers and events cover %0d triggers of %0d", next_trigger, trigger_l1id.size()));
    check(hits_out_sum == emitted_hits, $sformatf(
          "hits out %0d, records carried %0d", hits_out_sum, emitted_hits));
    check(late_discard_sum == popped_hits - emitted_hits, $sformatf(
          "late discards %0d, popped %0d, handed %0d", late_discard_sum, popped_hits, emitted_hits
          ));
    check(late_discard_sum > 0, "no late discard seen");
    check(reject_markers_out > 0, "no rejection marker after an event");
    check(pending_markers_out > 0, "no pending marker");
    check(ecr_markers_out > 0, "no marker after an event with an ECR before its rejections");
    check(ecr_first_rejects > 0, "no first rejection of an entry in the cycle of an ECR");
    check(timeout_cycle.size() == 0, "timeout pulses without timeout items");
    for (column = 0; column < NumColumns; column++) begin
      check(resync_requests[column] == resync_acks[column], "resync request without ack");
    end

    $display("events %0d, records %0d, timeouts %0d, markers %0d (%0d after events), releases %0d",
             events_out, records_out, timeouts_out, markers_out, reject_markers_out, releases);
    $display("hits out %0d, late discards %0d, checks %0d", hits_out_sum, late_discard_sum, checks);
    $display("%0d markers after events with an ECR before their rejections", ecr_markers_out);
    $display("%0d entries with their first rejection in the cycle of an ECR", ecr_first_rejects);
    $display("flush markers before their ack %0d, cycles with two or more markers on the way %0d",
             early_markers, waiting_overlaps);
    check(early_markers == planned_early && planned_early > 0, $sformatf(
          "%0d flush markers before their ack, %0d planned", early_markers, planned_early));
    check(planned_resyncs >= 3, "fewer than three resyncs");
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
