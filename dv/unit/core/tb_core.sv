// Unit test of nd_core: a top core feeding a second core, checked against a
// model of the region slots, the fine values and the chain written from the
// specification

`include "nd_assert.svh"

module tb_core;

  import nd_pkg::*;

  localparam int unsigned Cores = 2;
  localparam int unsigned CorePixels = CoreSize * CoreSize;
  localparam int unsigned AllPixels = Cores * CorePixels;
  localparam int unsigned AllRegions = Cores * CoreRegions;
  localparam logic [CoreColWidth-1:0] Column = 6'd5;
  localparam int DecideDelayCrossings = DecideDelay;
  localparam int StampSpan = 1 << StampWidth;

  // Clock, phase and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1.0 clk = !clk;
  end

  // Devices under test
  logic crossing_stb;
  nd_bcast_t bcast;
  logic column_enable;
  logic column_enable_next;
  logic [Cores-1:0][CorePixels-1:0] disc;
  logic [Cores-1:0][CorePixels-1:0][TrimWidth-1:0] trim;
  logic [Cores-1:0][CorePixels-1:0] inject;
  logic [Cores-1:0] hitor;
  logic [Cores-1:0][6:0] stored;
  logic [Cores-1:0][6:0] lost;
  logic [Cores-1:0][CoreDropCountWidth-1:0] dropped;
  logic [Cores-1:0][CoreDropParts-1:0][CoreDropCountWidth-1:0] dropped_parts;

  // Each core gives its dropped hits as partial counts
  always_comb begin
    for (int core = 0; core < Cores; core++) begin
      dropped[core] = '0;
      for (int part = 0; part < CoreDropParts; part++) begin
        dropped[core] = dropped[core] + dropped_parts[core][part];
      end
    end
  end
  logic [Cores-1:0][CoreReadDropWidth-1:0] read_dropped;
  logic link_valid;
  logic link_ready;
  nd_chain_item_t link_item;
  logic out_valid;
  logic out_ready;
  nd_chain_item_t out_item;
  nd_chain_item_t no_item;
  logic top_in_ready;

  assign no_item = '0;

  nd_core u_top (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .crossing_stb_i (crossing_stb),
      .bcast_i        (bcast),
      .core_row_i     (6'd0),
      .core_col_i     (Column),
      .is_top_i       (1'b1),
      .column_enable_i(column_enable_next),
      .disc_i         (disc[0]),
      .trim_o         (trim[0]),
      .inject_o       (inject[0]),
      .in_valid_i     (1'b0),
      .in_ready_o     (top_in_ready),
      .in_item_i      (no_item),
      .out_valid_o    (link_valid),
      .out_ready_i    (link_ready),
      .out_item_o     (link_item),
      .hitor_o        (hitor[0]),
      .stored_o       (stored[0]),
      .lost_o         (lost[0]),
      .dropped_o      (dropped_parts[0]),
      .read_dropped_o (read_dropped[0])
  );

  nd_core u_second (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .crossing_stb_i (crossing_stb),
      .bcast_i        (bcast),
      .core_row_i     (6'd1),
      .core_col_i     (Column),
      .is_top_i       (1'b0),
      .column_enable_i(column_enable_next),
      .disc_i         (disc[1]),
      .trim_o         (trim[1]),
      .inject_o       (inject[1]),
      .in_valid_i     (link_valid),
      .in_ready_o     (link_ready),
      .in_item_i      (link_item),
      .out_valid_o    (out_valid),
      .out_ready_i    (out_ready),
      .out_item_o     (out_item),
      .hitor_o        (hitor[1]),
      .stored_o       (stored[1]),
      .lost_o         (lost[1]),
      .dropped_o      (dropped_parts[1]),
      .read_dropped_o (read_dropped[1])
  );

  // Per-region loss of the last edge. The specification leaves the readout
  // time of a matched slot open, so where a leading edge meets a full region
  // whose slot may just have been read out, this settles which way it went.
  logic [AllRegions-1:0][2:0] region_lost;
  logic [AllRegions-1:0][2:0] region_stored;
  int edge_region[AllRegions];

  for (genvar region = 0; region < CoreRegions; region++) begin : gen_probe
    assign region_lost[region] = u_top.gen_region[region].u_region.lost_o;
    assign region_stored[region] = u_top.gen_region[region].u_region.stored_o;
    assign region_stored[CoreRegions+region] = u_second.gen_region[region].u_region.stored_o;
    assign region_lost[CoreRegions+region] = u_second.gen_region[region].u_region.lost_o;
  end

  // Most closed tags a core held before gathering them
  int most_waiting_tags;

  always @(posedge clk) begin
    if (int'(u_top.u_ctrl.outstanding) > most_waiting_tags)
      most_waiting_tags = int'(u_top.u_ctrl.outstanding);
    if (int'(u_second.u_ctrl.outstanding) > most_waiting_tags)
      most_waiting_tags = int'(u_second.u_ctrl.outstanding);
  end

  // Closes a core did not add to its count, seen at its crossing clock. A
  // resync edge replaces the count, so its close is left out.
  int closes_held;
  bit [Cores-1:0] close_due;
  logic [Cores-1:0][ClosedCountWidth-1:0] total_before;

  always @(posedge u_top.clk_bx) begin
    if (rst_n && close_due[0]
        && (u_top.u_ctrl.close_total_q != ClosedCountWidth'(total_before[0] + 1'b1))) begin
      closes_held++;
    end
    close_due[0] = rst_n && u_top.u_ctrl.bcast_i.close_valid && !u_top.u_ctrl.resync_i;
    total_before[0] = u_top.u_ctrl.close_total_q;
  end

  always @(posedge u_second.clk_bx) begin
    if (rst_n && close_due[1]
        && (u_second.u_ctrl.close_total_q != ClosedCountWidth'(total_before[1] + 1'b1))) begin
      closes_held++;
    end
    close_due[1] = rst_n && u_second.u_ctrl.bcast_i.close_valid && !u_second.u_ctrl.resync_i;
    total_before[1] = u_second.u_ctrl.close_total_q;
  end

  // A resync drops whatever the chain holds, so an item may vanish at its
  // edge, and a disabled core drops it in any cycle
  logic resync_edge;
  assign resync_edge = crossing_stb && (u_top.word_q.op.op == BcastResync) &&
      (u_top.word_q.op.column == Column);

  `ND_ASSERT(
      link_held_a,
      (link_valid && !link_ready && !resync_edge && u_top.enable_q) |=> (link_valid && $stable
      (link_item)), clk, rst_n)
  `ND_ASSERT(
      out_held_a,
      (out_valid && !out_ready && !resync_edge && u_second.enable_q) |=> (out_valid && $stable
      (out_item)), clk, rst_n)

  // Capture clock of each core stopped while its first region holds a slot
  logic [Cores-1:0] stopped_with_slot;

  always @(posedge clk) begin
    if (rst_n && !u_top.fine_enable && (u_top.gen_region[0].u_region.state_q != '0))
      stopped_with_slot[0] <= 1'b1;
    if (rst_n && !u_second.fine_enable && (u_second.gen_region[0].u_region.state_q != '0))
      stopped_with_slot[1] <= 1'b1;
  end

  // Case settings
  int latency;
  int window;
  int crossings;
  int ready_percent;
  int errors;
  int records_checked;
  int dones_checked;
  int readbacks_checked;
  int losses_seen;
  int ambiguous_resolved;
  int fine_values_seen;
  int fine_values_expected;
  // Cycles from the strobe before to the last one, 0 when there was none since reset
  int strobe_gap;
  longint strobe_cycle;
  bit strobe_seen;
  localparam int StrobePhase = 5;
  string case_name;

  // Plan of the case, by crossing
  logic [AllPixels-1:0] disc_plan[int];
  // Levels added in single cycles, by crossing and phase, and crossings made
  // longer by a late strobe
  logic [AllPixels-1:0] cycle_plan[longint];
  int stretch_plan[int];
  bit trigger_plan[int];
  nd_bcast_op_t op_plan[int];
  bit flush_plan[int];
  bit hold_ready_plan[int];
  // Cycles the output is held from phase 5 of the crossing before
  int hold_cycles_plan[int];
  bit disable_plan[int];
  // Crossings in which the builder hands over every closed tag without this
  // column, as it does while the column is disabled or waits for its resync
  bit hand_over_plan[int];
  int waiting_closes;
  int handed_over_tags;
  // Most tags closed at once and not yet seen at the output
  int most_closed_tags;
  // Trigger unit played by the testbench
  int trigger_tag_at[int];
  int next_tag;
  bit tag_busy[NumTags];
  bit tag_closed[NumTags];
  int tag_close_crossing[NumTags];
  // Tags the builder passed in a disabled column before they closed, and
  // restart tags taken from the builder's position rather than the core's
  bit tag_passed[NumTags];
  bit restart_at_builder;
  int passed_closes;
  // Tags between the builder's position and the next tag, when the column was
  // enabled again before the builder passed them
  int restart_behind;
  int tag_closes[NumTags];
  // Resyncs by crossing, and slots decided by a resync's word for the tag that
  // word closes
  int resync_closed_at[int];
  int resync_close_tag_at[int];
  int closing_slots;
  // Hits of slots matched for such a tag, which the core drops at its close
  // and counts by the edge after, and the number of such slots
  int passed_drop_next[Cores];
  int passed_slots;

  // Model of the region slots
  typedef struct {
    int state;  // 1 waiting, 2 matched
    int stamp;
    bit [RegionPixels-1:0] counting;
    int tot[RegionPixels];
    int fine[RegionPixels];
    int first_tag;
    int last_tag;
    int last_close;
    bit certain_free;
    bit tentative;
    // Tags of the run that the builder handed over without this column
    bit [WindowMax-1:0] handed_over;
  } model_slot_t;

  model_slot_t slots[AllRegions][$];
  bit [AllPixels-1:0] previous_sample;
  nd_pixel_config_t pixel_cfg[AllPixels];
  int stored_count[Cores];
  int lost_count[Cores];
  int edge_stored[Cores];
  int edge_lost[Cores];

  // Hits a resync or disable drops at the last edge. A slot whose tags have
  // not closed is counted once by its own core. Once a tag has closed, its
  // record may sit in the queue or in a chain stage of either core, so then
  // only bounds on the sum over both cores are known: every slot with tags
  // left counts at least once and at most once for each of them.
  int edge_drop_exact[Cores];
  int edge_drop_low;
  int edge_drop_high;
  bit edge_drop_known;
  int drops_checked;
  int drops_exact;
  int dropped_hits;
  int dropped_count[Cores];
  bit dropped_count_known;
  bit edge_hitor[Cores];
  int force_left;
  logic [InjectMaskWidth-1:0] force_row_mask;
  logic [InjectMaskWidth-1:0] force_col_mask;

  // Ambiguous leading edges waiting for the next edge: region and pixel count
  int ambiguous_pixels[AllRegions];

  // Expected and received records per tag: key core_row, region, tot
  longint expected_records[NumTags][$];
  longint received_records[NumTags][$];
  int last_rank[NumTags];
  int expected_done_tag;
  int expected_readback[$];
  // Reads waiting at a resync or disable, and the drops the cores counted
  int optional_readback[$];
  int reads_counted;
  int reads_counted_total;

  // Dropped reads, held for a crossing from each edge
  always @(posedge clk) begin
    if (rst_n && crossing_stb) reads_counted += int'(read_dropped[0]) + int'(read_dropped[1]);
  end

  // Time and the latency from a close to its done token at the output
  longint cycle;
  longint close_cycle[NumTags];
  bit tag_has_records[NumTags];
  longint empty_latency_min;
  longint empty_latency_max;
  int crossing;
  int phase;
  bit running;
  int ready_hold;

  function automatic int pixel_index(int core, int row, int col);
    return core * CorePixels + row * CoreSize + col;
  endfunction

  function automatic int region_of(int core, int row, int col);
    return core * CoreRegions + (row / RegionSize) * (CoreSize / RegionSize) + col / RegionSize;
  endfunction

  function automatic int pixel_of_region(int global_region, int pixel);
    int core;
    int region;
    int row;
    int col;
    core = global_region / CoreRegions;
    region = global_region % CoreRegions;
    row = (region / 4) * 2 + pixel / 2;
    col = (region % 4) * 2 + pixel % 2;
    return pixel_index(core, row, col);
  endfunction

  // Scan rank of a region: quarter-core first, then the region in the quarter
  function automatic int scan_rank(int region);
    int row;
    int col;
    row = region / 4;
    col = region % 4;
    return ((row / 2) * 2 + col / 2) * 4 + (row % 2) * 2 + col % 2;
  endfunction

  function automatic longint record_key(int core_row, int region, logic [15:0] tot, int stamp,
                                        logic [15:0] fine);
    return (longint'(core_row) << 38) | (longint'(region) << 34) | (longint'(stamp % 4) << 32)
        | (longint'(fine) << 16) | longint'(tot);
  endfunction

  // Record key of a model slot
  function automatic longint slot_key(int region, model_slot_t slot);
    logic [15:0] pixel_tot;
    logic [15:0] pixel_fine;
    for (int pixel = 0; pixel < RegionPixels; pixel++) begin
      pixel_tot[4*pixel+:4]  = 4'(slot.tot[pixel]);
      pixel_fine[4*pixel+:4] = 4'(slot.fine[pixel]);
    end
    return record_key(
        region / CoreRegions, region % CoreRegions, pixel_tot, slot.stamp, pixel_fine
    );
  endfunction

  function automatic int readback_key(int core_row, logic [2:0] kind, int region,
                                      logic [15:0] data);
    return (core_row << 24) | (int'(kind) << 20) | (region << 16) | int'(data);
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("[%s] crossing %0d: %s", case_name, crossing, message);
  endfunction

  // Triggers covering a stamp
  function automatic void covering_triggers(input int stamp, output int first, output int count);
    first = 0;
    count = 0;
    for (int t = stamp + latency; t <= stamp + latency + window - 1; t++) begin
      if (trigger_tag_at.exists(t)) begin
        if (count == 0) first = trigger_tag_at[t];
        count++;
      end
    end
  endfunction

  // Broadcast word of crossing m
  function automatic nd_bcast_t make_word(int m);
    nd_bcast_t word;
    int first;
    int count;
    int decide;
    word = '0;
    word.stamp = StampWidth'(m % StampSpan);
    decide = m - latency - window + 1 - DecideDelayCrossings;
    word.decide_valid = 1'b1;
    word.decide_stamp = StampWidth'((decide % StampSpan + StampSpan) % StampSpan);
    covering_triggers(decide, first, count);
    word.first_tag = TagWidth'(first);
    word.tag_count = TagCountWidth'(count);
    if (trigger_tag_at.exists(m - window + 1 - DecideDelayCrossings)) begin
      word.close_valid = 1'b1;
      word.close_tag   = TagWidth'(trigger_tag_at[m-window+1-DecideDelayCrossings]);
    end
    word.flush = flush_plan.exists(m);
    word.op = op_plan.exists(m) ? op_plan[m] : '0;
    if (word.op.op == BcastResync) begin
      // Closed tags from the restart tag, this word's close included
      nd_resync_data_t resync_data = '0;
      int closed = 0;
      int restart;
      // A builder that has handed over every event so far restarts the
      // column at the next tag, ahead of the triggers still open
      restart = restart_at_builder ? (next_tag - restart_behind + NumTags) % NumTags :
          expected_done_tag;
      // The word before this one is built but not yet applied, so its close
      // counts as well
      while (closed < int'(NumTags) && (tag_closed[(restart+closed)%NumTags] ||
             (word_built.close_valid &&
              (int'(word_built.close_tag) == (restart + closed) % NumTags)))) begin
        closed++;
      end
      if (word.close_valid && (int'(word.close_tag) == (restart + closed) % NumTags)) begin
        closed++;
      end
      // Tags before a restart ahead of the closes count below zero
      for (int back = 1; back <= int'(NumTags) && closed <= 0; back++) begin
        int tag;
        tag = (restart - back + NumTags) % NumTags;
        if (!tag_busy[tag] || tag_closed[tag]) break;
        if (word_built.close_valid && (int'(word_built.close_tag) == tag)) break;
        if (word.close_valid && (int'(word.close_tag) == tag)) break;
        closed--;
      end
      resync_data.restart_tag = TagWidth'(restart);
      resync_data.closed = ClosedCountWidth'(closed);
      word.op.data = resync_data;
    end
    return word;
  endfunction

  function automatic bit selected_for_injection(int pixel, logic [7:0] row_mask,
                                                logic [7:0] col_mask);
    int row;
    int col;
    row = (pixel % CorePixels) / CoreSize;
    col = pixel % CoreSize;
    return pixel_cfg[pixel].inject_enable && row_mask[row] && col_mask[col];
  endfunction

  // Tags of a slot's run not yet seen at the output, split into closed ones
  // and ones still to close
  function automatic void drop_bounds(input int region, input int index);
    int hits;
    int closed_left;
    int open_left;
    int run;
    longint key;
    model_slot_t slot;
    slot = slots[region][index];
    key  = slot_key(region, slot);
    hits = 0;
    for (int pixel = 0; pixel < RegionPixels; pixel++) hits += (slot.tot[pixel] != 0);
    closed_left = 0;
    open_left = 0;
    run = (slot.last_tag - slot.first_tag + NumTags) % NumTags + 1;
    for (int offset = 0; offset < run; offset++) begin
      int tag;
      bit received;
      tag = (slot.first_tag + offset) % NumTags;
      // The builder passed the column for this tag, so its record is still
      // in the core or its slot still owes it
      if (slot.handed_over[offset]) begin
        closed_left++;
        continue;
      end
      received = 1'b0;
      foreach (received_records[tag][item]) begin
        if (received_records[tag][item] == key) received = 1'b1;
      end
      // A tag whose done token has left is no longer owed
      if (received || !tag_busy[tag]) continue;
      if (tag_closed[tag]) closed_left++;
      else open_left++;
    end
    if (closed_left + open_left == 0) return;
    edge_drop_low += hits;
    edge_drop_high += hits * (closed_left + ((open_left > 0) ? 1 : 0));
    if (closed_left == 0) edge_drop_exact[region/CoreRegions] += hits;
    else edge_drop_known = 1'b0;
  endfunction

  function automatic void count_drops();
    for (int region = 0; region < AllRegions; region++) begin
      for (int index = 0; index < slots[region].size(); index++) begin
        if (slots[region][index].state == 2) drop_bounds(region, index);
      end
    end
  endfunction

  // The builder hands the closed tags over in order without this column, and
  // the trigger side takes them again. The slots matched for them stay in
  // the regions until a resync or disable drops them.
  function automatic void hand_over_closed();
    while (tag_closed[expected_done_tag]) begin
      int tag;
      tag = expected_done_tag;
      for (int region = 0; region < AllRegions; region++) begin
        for (int index = 0; index < slots[region].size(); index++) begin
          int offset;
          int run;
          if (slots[region][index].state != 2) continue;
          offset = (tag - slots[region][index].first_tag + NumTags) % NumTags;
          run = (slots[region][index].last_tag - slots[region][index].first_tag + NumTags)
              % NumTags + 1;
          if (offset < run) slots[region][index].handed_over[offset] = 1'b1;
        end
      end
      expected_records[tag].delete();
      received_records[tag].delete();
      last_rank[tag] = 0;
      tag_has_records[tag] = 1'b0;
      tag_busy[tag] = 1'b0;
      tag_closed[tag] = 1'b0;
      expected_done_tag = (tag + 1) % NumTags;
      handed_over_tags++;
    end
  endfunction

  // Slot release after a done token
  function automatic void release_tag(int tag);
    for (int region = 0; region < AllRegions; region++) begin
      for (int index = 0; index < slots[region].size(); index++) begin
        if ((slots[region][index].state == 2) && (slots[region][index].last_tag == tag)) begin
          slots[region][index].certain_free = 1'b1;
        end
      end
    end
  endfunction

  function automatic bit same_records(longint expected[$], longint received[$]);
    if (expected.size() != received.size()) return 1'b0;
    foreach (expected[index]) begin
      if (expected[index] != received[index]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Chain output
  task automatic take_item(nd_chain_item_t item);
    int tag;
    int rank;
    tag = int'(item.tag);
    case (item.kind)
      ItemRecord: begin
        if (!tag_closed[tag]) fail($sformatf("record for tag %0d before its close", tag));
        if (item.core_row > 1) fail($sformatf("record from core row %0d", item.core_row));
        rank = int'(item.core_row) * CoreRegions + scan_rank(int'(item.region));
        if (rank < last_rank[tag]) begin
          fail($sformatf(
               "record of tag %0d out of scan order (rank %0d after %0d)", tag, rank, last_rank[tag]
               ));
        end
        last_rank[tag] = rank;
        received_records[tag].push_back(
            record_key(
            int'(item.core_row), int'(item.region), item.tot, int'(item.stamp_low), item.fine));
        for (int pixel = 0; pixel < RegionPixels; pixel++) begin
          if (item.fine[pixel] != FineNone) fine_values_seen++;
        end
        records_checked++;
      end
      ItemDone: begin
        longint expected[$];
        longint received[$];
        if ((item.stamp_low != '0) || (item.fine != '0)) fail("done token with fine fields set");
        if (tag != expected_done_tag) begin
          fail($sformatf("done token %0d, expected %0d", tag, expected_done_tag));
        end
        if (!tag_closed[tag]) fail($sformatf("done token for tag %0d before its close", tag));
        expected = expected_records[tag];
        received = received_records[tag];
        expected.sort();
        received.sort();
        if (!same_records(expected, received)) begin
          fail($sformatf(
               "tag %0d: %0d records expected, %0d received", tag, expected.size(), received.size()
               ));
          foreach (expected[index]) $display("  expected %h", expected[index]);
          foreach (received[index]) $display("  received %h", received[index]);
        end
        if (!tag_has_records[tag] && (ready_percent == 100)) begin
          if (cycle - close_cycle[tag] < empty_latency_min)
            empty_latency_min = cycle - close_cycle[tag];
          if (cycle - close_cycle[tag] > empty_latency_max)
            empty_latency_max = cycle - close_cycle[tag];
        end
        tag_has_records[tag] = 1'b0;
        expected_records[tag].delete();
        received_records[tag].delete();
        last_rank[tag]  = 0;
        tag_busy[tag]   = 1'b0;
        tag_closed[tag] = 1'b0;
        release_tag(tag);
        expected_done_tag = (expected_done_tag + 1) % NumTags;
        dones_checked++;
      end
      ItemReadback: begin
        int key;
        int found;
        int first;
        if ((item.stamp_low != '0) || (item.fine != '0)) fail("readback with fine fields set");
        key   = readback_key(int'(item.core_row), item.tag[2:0], int'(item.region), item.tot);
        found = -1;
        first = -1;
        foreach (expected_readback[index]) begin
          if ((first < 0) && ((expected_readback[index] >> 24) == int'(item.core_row))) begin
            first = index;
          end
          if ((found < 0) && (expected_readback[index] == key)) found = index;
        end

        // Reads of one core are answered in command order, and a read that
        // waited at a resync or disable may still come back
        if (found < 0) begin
          foreach (optional_readback[index]) begin
            if ((found < 0) && (optional_readback[index] == key)) found = index;
          end
          if (found < 0) begin
            fail($sformatf("unexpected readback %h", key));
          end else begin
            optional_readback.delete(found);
            readbacks_checked++;
          end
        end else if (found != first) begin
          fail($sformatf(
               "readback %h of core %0d came before %h, which was read earlier",
               key,
               item.core_row,
               expected_readback[first]
               ));
          expected_readback.delete(found);
        end else begin
          expected_readback.delete(found);
          readbacks_checked++;
        end
      end
      default: fail("item of unknown kind");
    endcase
  endtask

  // Front-end level of every pixel in one cycle
  function automatic logic [AllPixels-1:0] level_at(int n, int cycle_phase);
    logic [AllPixels-1:0] bits;
    longint key;
    key  = longint'(n) * 64 + cycle_phase;
    bits = disc_plan.exists(n) ? disc_plan[n] : '0;
    if (cycle_plan.exists(key)) bits |= cycle_plan[key];
    return bits;
  endfunction

  function automatic int crossing_length(int n);
    return CyclesPerCrossing + (stretch_plan.exists(n) ? stretch_plan[n] : 0);
  endfunction

  // Fine value of a pixel with a leading edge in crossing n: the last window
  // cycle whose level is high after a low one. The window is the 12 cycles
  // after the strobe of n-1, and an injection of this crossing forces the
  // pixel from its fine phase on.
  function automatic int model_fine(int n, int pixel, bit forced, bit injected_now,
                                    int inject_phase);
    bit level_before;
    int value;
    value = -1;
    level_before = previous_sample[pixel];
    for (int w = 0; w < FineCycles; w++) begin
      int level_crossing;
      int level_phase;
      bit level;
      level_crossing = (w < FineCycles - StrobePhase - 1) ? n - 1 : n;
      level_phase = (w < FineCycles - StrobePhase - 1) ? StrobePhase + 1 + w :
          w - (FineCycles - StrobePhase - 1);
      level = level_at(level_crossing, level_phase) [pixel] ||
          (forced && (!injected_now || (w >= inject_phase)));
      if (level && !level_before) value = w;
      level_before = level;
    end
    if (value < 0) begin
      fail($sformatf("model found no rise of pixel %0d in crossing %0d", pixel, n));
      value = FineNone;
    end
    return value;
  endfunction

  // Model of one crossing edge
  task automatic model_edge(int n, nd_bcast_t word);
    logic [AllPixels-1:0] sample;
    logic [AllPixels-1:0] forced;
    int decide;
    bit injected_now;
    int inject_phase;
    bit resync_now;

    resync_now = (word.op.op == BcastResync) && (word.op.column == Column);
    if (resync_now) begin
      nd_resync_data_t resync_data;
      resync_data = word.op.data;
      resync_closed_at[n] = int'($signed(resync_data.closed));
      resync_close_tag_at[n] = word.close_valid ? int'(word.close_tag) : -1;
    end

    // Ambiguous leading edges of the last edge, settled by the region's own
    // lost count, which must be one of the two allowed values
    for (int region = 0; region < AllRegions; region++) begin
      if (ambiguous_pixels[region] > 0) begin
        int core;
        int extra;
        core  = region / CoreRegions;
        extra = int'(region_lost[region]);
        if (extra == ambiguous_pixels[region]) begin
          for (int index = slots[region].size() - 1; index >= 0; index--) begin
            if (slots[region][index].tentative) slots[region].delete(index);
          end
          edge_lost[core] += extra;
          edge_stored[core] -= extra;
          edge_region[region] = -extra;
          lost_count[core] += extra;
          stored_count[core] -= extra;
          losses_seen++;
        end else if (extra == 0) begin
          // Slots are read out in tag order, so the slot that made room is the
          // one with the earliest last tag, even if its done token has been
          // seen since
          int oldest;
          oldest = -1;
          for (int index = 0; index < slots[region].size(); index++) begin
            if (slots[region][index].tentative) begin
              slots[region][index].tentative = 1'b0;
            end else if ((slots[region][index].state == 2)
                         && (slots[region][index].last_close < n - 1)) begin
              if ((oldest < 0)
                  || (slots[region][index].last_close < slots[region][oldest].last_close)) begin
                oldest = index;
              end
            end
          end
          if (oldest >= 0) slots[region][oldest].certain_free = 1'b1;
        end else begin
          fail($sformatf(
               "region %0d lost %0d hits, the model allows 0 or %0d",
               region,
               extra,
               ambiguous_pixels[region]
               ));
        end
        ambiguous_pixels[region] = 0;
        ambiguous_resolved++;
      end
    end

    // Per-region result of the last edge: positive stored, negative lost
    for (int region = 0; region < AllRegions; region++) begin
      int from_design;
      from_design = int'(region_stored[region]) - int'(region_lost[region]);
      if (from_design != edge_region[region]) begin
        fail($sformatf(
             "region %0d stored %0d lost %0d, model %0d",
             region,
             region_stored[region],
             region_lost[region],
             edge_region[region]
             ));
        for (int index = 0; index < slots[region].size(); index++) begin
          $display("  slot stamp %0d state %0d last tag %0d close %0d", slots[region][index].stamp,
                   slots[region][index].state, slots[region][index].last_tag,
                   slots[region][index].last_close);
        end
      end
      edge_region[region] = 0;
    end

    // Dropped hits of the last edge
    begin
      int total;
      total = int'(dropped[0]) + int'(dropped[1]);
      if (edge_drop_known) begin
        for (int core = 0; core < Cores; core++) begin
          if (int'(dropped[core]) != edge_drop_exact[core]) begin
            fail($sformatf(
                 "core %0d dropped %0d hits, expected %0d",
                 core,
                 dropped[core],
                 edge_drop_exact[core]
                 ));
          end
        end
        if (edge_drop_high != 0) drops_exact++;
      end else if ((total < edge_drop_low) || (total > edge_drop_high)) begin
        fail($sformatf(
             "cores dropped %0d hits, expected %0d to %0d", total, edge_drop_low, edge_drop_high));
      end
      if (edge_drop_high != 0) drops_checked++;
      dropped_hits += total;
      edge_drop_exact = '{default: 0};
      edge_drop_low   = 0;
      edge_drop_high  = 0;
      edge_drop_known = 1'b1;
      for (int core = 0; core < Cores; core++) begin
        edge_drop_exact[core] = passed_drop_next[core];
        edge_drop_low += passed_drop_next[core];
        edge_drop_high += passed_drop_next[core];
        passed_drop_next[core] = 0;
      end
    end

    // Outputs of the last edge
    for (int core = 0; core < Cores; core++) begin
      if ((int'(stored[core]) != edge_stored[core]) || (int'(lost[core]) != edge_lost[core])) begin
        fail($sformatf(
             "core %0d stored/lost %0d/%0d, expected %0d/%0d",
             core,
             stored[core],
             lost[core],
             edge_stored[core],
             edge_lost[core]
             ));
      end
      if (hitor[core] != edge_hitor[core]) begin
        fail($sformatf("core %0d hit-OR %0b, expected %0b", core, hitor[core], edge_hitor[core]));
      end
    end

    // Analog injection, registered at the edge before, and trim
    for (int pixel = 0; pixel < AllPixels; pixel++) begin
      bit expected;
      expected = (analog_word.op.op == BcastInject) && !analog_word.op.digital &&
          selected_for_injection(pixel, analog_word.op.data[7:0], analog_word.op.data[15:8]);
      if (inject[pixel/CorePixels][pixel%CorePixels] != expected) begin
        fail($sformatf("inject of pixel %0d is %0b", pixel, !expected));
      end
      if (trim[pixel/CorePixels][pixel%CorePixels] != pixel_cfg[pixel].trim) begin
        fail($sformatf(
             "trim of pixel %0d is %0d, expected %0d",
             pixel,
             trim[pixel/CorePixels][pixel%CorePixels],
             pixel_cfg[pixel].trim
             ));
      end
    end

    // Slots read out for their last tag
    for (int region = 0; region < AllRegions; region++) begin
      for (int index = slots[region].size() - 1; index >= 0; index--) begin
        if (slots[region][index].certain_free) slots[region].delete(index);
      end
    end

    // Resync drops matched slots and restarts the tag order
    if (((word.op.op == BcastResync) && (word.op.column == Column)) || !column_enable) begin
      count_drops();
      while (expected_readback.size() != 0) begin
        optional_readback.push_back(expected_readback.pop_front());
      end
    end
    if ((word.op.op == BcastResync) && (word.op.column == Column)) begin
      for (int region = 0; region < AllRegions; region++) begin
        for (int index = slots[region].size() - 1; index >= 0; index--) begin
          if (slots[region][index].state == 2) slots[region].delete(index);
        end
      end
      for (int tag = 0; tag < NumTags; tag++) begin
        expected_records[tag].delete();
        received_records[tag].delete();
        last_rank[tag] = 0;
      end
      // Tags before the restart are owed by the builder's other columns
      while (expected_done_tag != int'(word.op.data[TagWidth-1:0])) begin
        if (tag_busy[expected_done_tag] && !tag_closed[expected_done_tag]) begin
          tag_passed[expected_done_tag] = 1'b1;
        end
        tag_closed[expected_done_tag] = 1'b0;
        tag_busy[expected_done_tag] = 1'b0;
        expected_done_tag = (expected_done_tag + 1) % NumTags;
      end
    end  // A disabled column keeps no matched slot
    if (!column_enable) begin
      for (int region = 0; region < AllRegions; region++) begin
        for (int index = slots[region].size() - 1; index >= 0; index--) begin
          if (slots[region][index].state == 2) slots[region].delete(index);
        end
      end
    end

    // Decision or flush
    decide = n - latency - window + 1 - DecideDelayCrossings;
    for (int region = 0; region < AllRegions; region++) begin
      for (int index = slots[region].size() - 1; index >= 0; index--) begin
        if (slots[region][index].state == 1) begin
          if (word.flush) begin
            slots[region].delete(index);
          end else if (slots[region][index].stamp == decide) begin
            int first;
            int count;
            covering_triggers(decide, first, count);

            // The core restarts after the close that a resync's word carries,
            // so a slot that word decides in an enabled column never gives
            // that tag. Its hits count as dropped at this edge and it keeps
            // the rest of its run.
            if (resync_now && column_enable && (count > 0) && word.close_valid
                && (first == int'(word.close_tag))) begin
              int hits;
              hits = 0;
              for (int pixel = 0; pixel < RegionPixels; pixel++) begin
                hits += (slots[region][index].tot[pixel] != 0);
              end
              edge_drop_exact[region/CoreRegions] += hits;
              edge_drop_low += hits;
              edge_drop_high += hits;
              closing_slots++;
              first = (first + 1) % NumTags;
              count--;
            end

            if (count == 0) begin
              slots[region].delete(index);
            end else begin
              slots[region][index].state = 2;
              slots[region][index].first_tag = first;
              slots[region][index].last_tag = (first + count - 1) % NumTags;
              slots[region][index].last_close = tag_close_crossing[(first+count-1)%NumTags];
              for (int offset = 0; offset < count; offset++) begin
                // No record for a tag the builder has passed
                if (tag_passed[(first+offset)%NumTags]) continue;
                tag_has_records[(first+offset)%NumTags] = 1'b1;
                expected_records[(first+offset)%NumTags].push_back(slot_key(
                                                                   region, slots[region][index]));
              end
            end
          end
        end
      end
    end

    // Sampling with masks and digital injection
    forced = '0;
    injected_now = (word.op.op == BcastInject) && word.op.digital;
    inject_phase = (int'(word.op.row[3:0]) > FinePhaseMax) ? FinePhaseMax : int'(word.op.row[3:0]);
    if (injected_now) begin
      force_left = (word.op.width == 0) ? 1 : int'(word.op.width);
      force_row_mask = word.op.data[7:0];
      force_col_mask = word.op.data[15:8];
    end
    if (force_left > 0) begin
      for (int pixel = 0; pixel < AllPixels; pixel++) begin
        forced[pixel] = selected_for_injection(pixel, force_row_mask, force_col_mask);
      end
      force_left--;
    end
    for (int pixel = 0; pixel < AllPixels; pixel++) begin
      sample[pixel] = level_at(n, StrobePhase) [pixel] | forced[pixel];
      if (pixel_cfg[pixel].mask) sample[pixel] = 1'b0;
    end

    // Leading edges, slots and ToT
    for (int core = 0; core < Cores; core++) begin
      edge_stored[core] = 0;
      edge_lost[core]   = 0;
      edge_hitor[core]  = 1'b0;
    end
    for (int region = 0; region < AllRegions; region++) begin
      int core;
      bit [RegionPixels-1:0] leading;
      bit [RegionPixels-1:0] high;
      int lead_count;
      core = region / CoreRegions;
      lead_count = 0;
      for (int pixel = 0; pixel < RegionPixels; pixel++) begin
        int index;
        index = pixel_of_region(region, pixel);
        high[pixel] = sample[index];
        leading[pixel] = column_enable && sample[index] && !previous_sample[index];
        if (leading[pixel]) lead_count++;
        if (column_enable && sample[index] && pixel_cfg[index].hitor_enable) edge_hitor[core] = 1;
      end

      // ToT of the slots already held
      for (int index = 0; index < slots[region].size(); index++) begin
        for (int pixel = 0; pixel < RegionPixels; pixel++) begin
          if (slots[region][index].counting[pixel]) begin
            if (high[pixel]) begin
              if (slots[region][index].tot[pixel] < TotMax) slots[region][index].tot[pixel]++;
            end else begin
              slots[region][index].counting[pixel] = 1'b0;
            end
          end
        end
      end

      if (lead_count > 0) begin
        int busy;
        int unsure;
        model_slot_t slot;
        busy   = 0;
        unsure = 0;
        for (int index = 0; index < slots[region].size(); index++) begin
          if ((slots[region][index].state == 2) && (slots[region][index].last_close < n)) begin
            unsure++;
          end else begin
            busy++;
          end
        end
        slot.state = 1;
        slot.stamp = n;
        slot.counting = leading;
        for (int pixel = 0; pixel < RegionPixels; pixel++) begin
          int index;
          index = pixel_of_region(region, pixel);
          slot.tot[pixel] = leading[pixel] ? 1 : 0;
          slot.fine[pixel] = FineNone;
          if (leading[pixel] && pixel_cfg[index].fine_enable && (strobe_gap == CyclesPerCrossing))
          begin
            slot.fine[pixel] = model_fine(n, index, forced[index], injected_now, inject_phase);
            fine_values_expected++;
          end
        end
        slot.first_tag = -1;
        slot.last_tag = -1;
        slot.last_close = 0;
        slot.certain_free = 1'b0;
        slot.tentative = 1'b0;
        slot.handed_over = '0;
        if (busy + unsure < RegionSlots) begin
          slots[region].push_back(slot);
          edge_stored[core] += lead_count;
          edge_region[region] = lead_count;
        end else if (busy >= RegionSlots) begin
          edge_lost[core] += lead_count;
          edge_region[region] = -lead_count;
          losses_seen++;
        end else begin
          // A matched slot may or may not have been read out by now
          slot.tentative = 1'b1;
          slots[region].push_back(slot);
          edge_stored[core] += lead_count;
          edge_region[region] = lead_count;
          ambiguous_pixels[region] = lead_count;
        end
      end
    end
    previous_sample = sample;

    // Operations that read or write the pixel configuration and counters
    for (int core = 0; core < Cores; core++) begin
      if ((word.op.op == BcastCountRead) && (word.op.column == Column)
          && (int'(word.op.row[5:0]) == core)) begin
        int value;
        nd_readback_kind_e kind;
        case (word.op.data[1:0])
          2'd0: begin
            value = stored_count[core];
            kind  = ReadbackStored;
          end
          2'd1: begin
            value = lost_count[core];
            kind  = ReadbackLost;
          end
          default: begin
            value = dropped_count[core];
            kind  = ReadbackDropped;
          end
        endcase
        expected_readback.push_back(readback_key(core, {1'b0, 2'(kind)}, 0, 16'(value)));
      end
    end
    if ((word.op.op == BcastPixRead) && (word.op.column == Column) && (word.op.row < 16)) begin
      int base;
      int row;
      row  = int'(word.op.row);
      base = pixel_index(row / 8, row % 8, 2 * int'(word.op.pair));
      expected_readback.push_back(readback_key(
                                  row / 8,
                                  {
                                    (row % 2 == 1), 2'(ReadbackPixel)
                                  },
                                  ((row % 8) / 2) * 4 + int'(word.op.pair),
                                  {
                                    pixel_cfg[base+1], pixel_cfg[base]
                                  }
                                  ));
    end
    if ((word.op.op == BcastPixWrite) && (word.op.column == Column)) begin
      for (int row = 0; row < Cores * CoreSize; row++) begin
        if (word.op.all_rows || (int'(word.op.row) == row)) begin
          int base;
          base = pixel_index(row / 8, row % 8, 2 * int'(word.op.pair));
          pixel_cfg[base] = word.op.data[7:0];
          pixel_cfg[base+1] = word.op.data[15:8];
        end
      end
    end

    // Counters and closes
    for (int core = 0; core < Cores; core++) begin
      stored_count[core] += edge_stored[core];
      lost_count[core] += edge_lost[core];
      dropped_count[core] += edge_drop_exact[core];
    end
    if (!edge_drop_known) dropped_count_known = 1'b0;
    if (word.close_valid) tag_closes[word.close_tag]++;
    if (word.close_valid && tag_passed[word.close_tag]) begin
      tag_passed[word.close_tag] = 1'b0;
      // The resync's own close is not one after the restart
      if (!resync_now) passed_closes++;
      // The slots matched for it are dropped and counted, and a slot with
      // later tags in its run stays for them
      for (int region = 0; region < AllRegions; region++) begin
        for (int index = 0; index < slots[region].size(); index++) begin
          int offset;
          int run;
          int hits;
          if (slots[region][index].state != 2) continue;
          offset = (int'(word.close_tag) - slots[region][index].first_tag + NumTags) % NumTags;
          run = (slots[region][index].last_tag - slots[region][index].first_tag + NumTags)
              % NumTags + 1;
          if (offset >= run) continue;
          hits = 0;
          for (int pixel = 0; pixel < RegionPixels; pixel++) begin
            hits += (slots[region][index].tot[pixel] != 0);
          end
          passed_drop_next[region/CoreRegions] += hits;
          passed_slots++;
          if (offset == run - 1) slots[region][index].certain_free = 1'b1;
        end
      end
    end else if (word.close_valid) begin
      tag_closed[word.close_tag]  = 1'b1;
      close_cycle[word.close_tag] = cycle;
    end
    if (hand_over_plan.exists(n)) begin
      if (word.close_valid && column_enable) waiting_closes++;
      hand_over_closed();
    end

    begin
      int closed_tags;
      closed_tags = 0;
      for (int tag = 0; tag < NumTags; tag++) closed_tags += tag_closed[tag];
      if (closed_tags > most_closed_tags) most_closed_tags = closed_tags;
    end

    // Trigger of this crossing
    if (trigger_plan.exists(n) && !tag_busy[next_tag]) begin
      trigger_tag_at[n] = next_tag;
      tag_busy[next_tag] = 1'b1;
      tag_close_crossing[next_tag] = n + window - 1 + DecideDelayCrossings;
      next_tag = (next_tag + 1) % NumTags;
    end
  endtask

  // Cycle loop
  // The cores keep the word that comes with a strobe and apply it at the next
  // one, so each word is built and driven one crossing before the model
  // applies it.
  nd_bcast_t word_now;
  nd_bcast_t word_built;
  // Word the analog pulses show, taken by the cores as it arrived
  nd_bcast_t analog_word;

  always @(posedge clk) begin
    cycle++;
    if (crossing_stb === 1'b1) begin
      strobe_gap   = strobe_seen ? int'(cycle - strobe_cycle) : 0;
      strobe_cycle = cycle;
      strobe_seen  = 1'b1;
    end
    if (running) begin
      if (out_valid && out_ready) take_item(out_item);

      if (phase == 5) begin
        model_edge(crossing, word_now);
        word_now = word_built;
        analog_word = word_now;
        word_built = make_word(crossing + 2);
        bcast <= word_built;
        // No item is taken between building the resync word and its edge, as
        // its restart tag is taken when it is built
        if (word_built.op.op == BcastResync) begin
          ready_hold = CyclesPerCrossing + 13;
        end else if (hold_ready_plan.exists(crossing + 1) || (word_now.op.op == BcastResync)) begin
          if (ready_hold < 13) ready_hold = 13;
        end else if (hold_cycles_plan.exists(crossing + 1)) begin
          ready_hold = hold_cycles_plan[crossing+1];
        end
      end

      if (phase == crossing_length(crossing) - 1) begin
        crossing++;
        phase = 0;
        column_enable <= !disable_plan.exists(crossing);
        column_enable_next <= !disable_plan.exists(crossing + 1);
      end else begin
        phase++;
      end
      disc <= level_at(crossing, phase);
      crossing_stb <= (phase == StrobePhase);

      if (ready_hold > 0) begin
        ready_hold--;
        out_ready <= 1'b0;
      end else begin
        out_ready <= ($urandom_range(99) < ready_percent);
      end
    end
  end

  // Case control
  task automatic clear_plan();
    disc_plan.delete();
    cycle_plan.delete();
    stretch_plan.delete();
    trigger_plan.delete();
    op_plan.delete();
    flush_plan.delete();
    hold_ready_plan.delete();
    hold_cycles_plan.delete();
    disable_plan.delete();
    hand_over_plan.delete();
  endtask

  task automatic start_case(string name, int case_latency, int case_window);
    case_name = name;
    latency = case_latency;
    window = case_window;
    running = 1'b0;
    // Flops with an asynchronous reset take it on the falling edge, so the
    // reset always starts from high
    rst_n = 1'b1;
    #0.3 rst_n = 1'b0;
    strobe_seen = 1'b0;
    strobe_gap  = 0;
    trigger_tag_at.delete();
    resync_closed_at.delete();
    resync_close_tag_at.delete();
    next_tag = 0;
    for (int tag = 0; tag < NumTags; tag++) begin
      tag_busy[tag] = 1'b0;
      tag_closed[tag] = 1'b0;
      tag_passed[tag] = 1'b0;
      tag_closes[tag] = 0;
      tag_close_crossing[tag] = 0;
      expected_records[tag].delete();
      received_records[tag].delete();
      last_rank[tag] = 0;
      tag_has_records[tag] = 1'b0;
    end
    for (int region = 0; region < AllRegions; region++) begin
      slots[region].delete();
      ambiguous_pixels[region] = 0;
      edge_region[region] = 0;
    end
    for (int pixel = 0; pixel < AllPixels; pixel++) pixel_cfg[pixel] = '0;
    for (int core = 0; core < Cores; core++) begin
      stored_count[core] = 0;
      lost_count[core] = 0;
      edge_stored[core] = 0;
      edge_lost[core] = 0;
      edge_drop_exact[core] = 0;
      passed_drop_next[core] = 0;
      dropped_count[core] = 0;
      edge_hitor[core] = 1'b0;
    end
    previous_sample = '0;
    force_left = 0;
    expected_done_tag = 0;
    edge_drop_low = 0;
    edge_drop_high = 0;
    edge_drop_known = 1'b1;
    drops_checked = 0;
    drops_exact = 0;
    dropped_hits = 0;
    dropped_count_known = 1'b1;
    expected_readback.delete();
    optional_readback.delete();
    reads_counted = 0;
    crossing = 0;
    phase = 0;
    ready_hold = 0;
    column_enable = 1'b1;
    column_enable_next = !disable_plan.exists(1);
    crossing_stb = 1'b0;
    out_ready = 1'b0;
    disc = level_at(0, 0);
    word_built = '0;
    word_now = make_word(0);
    word_built = make_word(1);
    analog_word = '0;
    bcast = word_built;
    repeat (4) @(posedge clk);
    #0.2 rst_n = 1'b1;
    // One strobe of its own brings the first word into the cores' copy before
    // the first crossing, as the periphery does after reset. The strobes
    // that follow keep a crossing's distance from it, as the cores assert.
    @(posedge clk);
    #0.2 crossing_stb = 1'b1;
    @(posedge clk);
    #0.2 crossing_stb = 1'b0;
    repeat (CyclesPerCrossing) @(posedge clk);
    #0.2 running = 1'b1;
  endtask

  // Run the plan, then stop hits and triggers until every tag is done
  task automatic finish_case(int drain);
    int start_errors;
    start_errors = errors;
    wait (crossing >= crossings + drain);
    // Read the counters of both cores, the dropped one where its value is known
    for (int core = 0; core < Cores; core++) begin
      for (int kind = 0; kind < (dropped_count_known ? 3 : 2); kind++) begin
        nd_bcast_op_t op;
        op = '0;
        op.op = BcastCountRead;
        op.column = Column;
        op.row = 9'(core);
        op.data = 16'(kind);
        op_plan[crossing+2+core*3+kind] = op;
      end
    end
    wait (crossing >= crossings + drain + 10);
    repeat (200) @(posedge clk);
    if (expected_readback.size() != 0)
      fail($sformatf("%0d readbacks missing", expected_readback.size()));
    if (optional_readback.size() != reads_counted) begin
      fail($sformatf(
           "%0d reads waiting at a resync or disable went unanswered, but %0d were counted",
           optional_readback.size(),
           reads_counted
           ));
    end
    reads_counted_total += reads_counted;
    for (int tag = 0; tag < NumTags; tag++) begin
      if (tag_closed[tag]) fail($sformatf("no done token for closed tag %0d", tag));
      if (tag_busy[tag] && (expected_records[tag].size() != 0)) begin
        fail($sformatf("tag %0d never closed with records waiting", tag));
      end
    end
    for (int core = 0; core < Cores; core++) begin
      for (int region = 0; region < CoreRegions; region++) begin
        if (ambiguous_pixels[core*CoreRegions+region] > 0) fail("ambiguity left at the end");
      end
    end
    $display(
        "[%s] done: %0d errors, records %0d, done tokens %0d, readbacks %0d, stored %0d/%0d, lost %0d/%0d",
        case_name, errors - start_errors, records_checked, dones_checked, readbacks_checked,
        stored_count[0], stored_count[1], lost_count[0], lost_count[1]);
    $display("[%s] dropped hits %0d at %0d edges, %0d of them exact, counters %s", case_name,
             dropped_hits, drops_checked, drops_exact, dropped_count_known ? "read" : "not read");
    running = 1'b0;
    @(posedge clk);
  endtask

  // Random pulses on a set of pixels
  task automatic random_hits(int first, int last, int percent, int max_length,
                             logic [Cores-1:0] core_mask);
    int left[AllPixels];
    for (int pixel = 0; pixel < AllPixels; pixel++) left[pixel] = 0;
    for (int n = first; n <= last; n++) begin
      logic [AllPixels-1:0] bits;
      bits = disc_plan.exists(n) ? disc_plan[n] : '0;
      for (int pixel = 0; pixel < AllPixels; pixel++) begin
        if (core_mask[pixel/CorePixels]) begin
          if (left[pixel] > 0) begin
            left[pixel]--;
            bits[pixel] = 1'b1;
          end else if ($urandom_range(999) < percent) begin
            left[pixel] = $urandom_range(max_length - 1);
            bits[pixel] = 1'b1;
          end
        end
      end
      disc_plan[n] = bits;
    end
  endtask

  task automatic random_triggers(int first, int last, int percent);
    for (int n = first; n <= last; n++) begin
      if ($urandom_range(99) < percent) trigger_plan[n] = 1'b1;
    end
  endtask

  task automatic pulse(int pixel, int first, int length);
    for (int n = first; n < first + length; n++) begin
      logic [AllPixels-1:0] bits;
      bits = disc_plan.exists(n) ? disc_plan[n] : '0;
      bits[pixel] = 1'b1;
      disc_plan[n] = bits;
    end
  endtask

  // Level high for a number of cycles from a crossing and phase
  task automatic cycle_pulse(int pixel, int first_crossing, int first_phase, int length);
    int n;
    int cycle_phase;
    n = first_crossing;
    cycle_phase = first_phase;
    for (int index = 0; index < length; index++) begin
      longint key;
      logic [AllPixels-1:0] bits;
      key = longint'(n) * 64 + cycle_phase;
      bits = cycle_plan.exists(key) ? cycle_plan[key] : '0;
      bits[pixel] = 1'b1;
      cycle_plan[key] = bits;
      cycle_phase++;
      if (cycle_phase == crossing_length(n)) begin
        n++;
        cycle_phase = 0;
      end
    end
  endtask

  // Level high from window cycle w of crossing n, which starts after the
  // strobe phase of crossing n-1
  task automatic window_pulse(int pixel, int n, int w, int length);
    if (w < FineCycles - StrobePhase - 1) cycle_pulse(pixel, n - 1, StrobePhase + 1 + w, length);
    else cycle_pulse(pixel, n, w - (FineCycles - StrobePhase - 1), length);
  endtask

  function automatic nd_bcast_op_t pixel_op(nd_bcast_op_e kind, int row, int pair, bit all_rows,
                                            logic [15:0] data);
    nd_bcast_op_t op;
    op = '0;
    op.op = kind;
    op.column = Column;
    op.row = 9'(row);
    op.pair = 2'(pair);
    op.all_rows = all_rows;
    op.data = data;
    return op;
  endfunction

  // Cases
  task automatic case_consecutive();
    clear_plan();
    crossings = 120;
    ready_percent = 100;
    // One region, pixel 0 in crossings 10 and 12, pixel 1 from 11 to 13
    pulse(pixel_index(0, 2, 2), 10, 1);
    pulse(pixel_index(0, 2, 2), 12, 2);
    pulse(pixel_index(0, 2, 3), 11, 3);
    pulse(pixel_index(1, 7, 7), 11, 1);
    pulse(pixel_index(1, 7, 7), 13, 1);
    for (int t = 30; t < 36; t++) trigger_plan[t] = 1'b1;
    for (int t = 60; t < 90; t += 3) trigger_plan[t] = 1'b1;
    start_case("consecutive crossings", 20, 3);
    finish_case(60);
  endtask

  task automatic case_windows(int case_window);
    clear_plan();
    crossings = 600;
    ready_percent = 70;
    random_hits(5, crossings - 40, 8, 6, 2'b11);
    random_triggers(30, crossings, 45);
    start_case($sformatf("window %0d", case_window), 16 + $urandom_range(20), case_window);
    finish_case(80);
  endtask

  task automatic case_all_slots_busy();
    int pixel;
    clear_plan();
    crossings = 100;
    ready_percent = 100;
    pixel = pixel_index(0, 0, 0);
    // Nine leading edges inside one slot lifetime: the ninth is lost
    for (int edge_index = 0; edge_index < 9; edge_index++) pulse(pixel, 10 + 2 * edge_index, 1);
    pulse(pixel_index(0, 1, 1), 26, 2);
    // Freed slot taken at the edge it is freed, by a hit a minimum-latency trigger selects
    pixel = pixel_index(1, 4, 4);
    for (int edge_index = 0; edge_index < 8; edge_index++) pulse(pixel, 40 + 2 * edge_index, 1);
    pulse(pixel_index(1, 5, 5), 40 + 16 + 6, 2);
    trigger_plan[40+16+6+16] = 1'b1;
    start_case("all slots busy", 16, 1);
    finish_case(60);
  endtask

  task automatic case_stamp_wrap();
    clear_plan();
    crossings = 2300;
    ready_percent = 80;
    random_hits(5, crossings - 1100, 2, 5, 2'b11);
    random_triggers(1000, crossings, 30);
    start_case("stamp wrap, latency 1000", 1000, 2);
    finish_case(1040);
  endtask

  task automatic case_long_pulse();
    clear_plan();
    crossings = 100;
    ready_percent = 100;
    pulse(pixel_index(0, 6, 1), 5, 60);
    pulse(pixel_index(1, 0, 6), 5, 14);
    pulse(pixel_index(1, 0, 7), 5, 15);
    pulse(pixel_index(1, 1, 6), 5, 16);
    trigger_plan[5+16] = 1'b1;
    start_case("pixel high at decision", 16, 1);
    finish_case(60);
  endtask

  task automatic case_same_tag_twice();
    clear_plan();
    crossings = 100;
    ready_percent = 100;
    pulse(pixel_index(0, 3, 4), 10, 1);
    pulse(pixel_index(0, 3, 4), 12, 1);
    pulse(pixel_index(0, 2, 5), 13, 3);
    pulse(pixel_index(1, 3, 4), 11, 1);
    pulse(pixel_index(1, 3, 4), 13, 1);
    trigger_plan[13+24] = 1'b1;
    trigger_plan[14+24] = 1'b1;
    start_case("two slots of one region, one tag", 24, 4);
    finish_case(60);
  endtask

  task automatic case_full_queue();
    clear_plan();
    crossings = 200;
    ready_percent = 60;
    // Every pixel fires in three crossings, the output stalls for 40 crossings
    for (int pixel = 0; pixel < AllPixels; pixel++) begin
      pulse(pixel, 10, 2);
      pulse(pixel, 14, 1);
      pulse(pixel, 18, 3);
    end
    for (int t = 30; t < 42; t++) trigger_plan[t] = 1'b1;
    for (int n = 40; n < 80; n++) hold_ready_plan[n] = 1'b1;
    random_hits(60, 150, 5, 4, 2'b11);
    random_triggers(80, 180, 30);
    start_case("full core queue", 20, 4);
    finish_case(80);
  endtask

  task automatic case_every_pixel();
    clear_plan();
    crossings = 80;
    ready_percent = 100;
    for (int pixel = 0; pixel < AllPixels; pixel++) pulse(pixel, 10, 1 + pixel % 15);
    trigger_plan[10+16] = 1'b1;
    start_case("every pixel firing", 16, 1);
    finish_case(60);
  endtask

  task automatic case_resync();
    clear_plan();
    crossings = 500;
    ready_percent = 50;
    random_hits(5, crossings - 40, 10, 5, 2'b11);
    random_triggers(25, crossings, 50);
    for (int n = 150; n < 160; n++) hold_ready_plan[n] = 1'b1;
    op_plan[160] = pixel_op(BcastResync, 0, 0, 0, 16'd0);
    op_plan[301] = pixel_op(BcastResync, 0, 0, 0, 16'd0);
    start_case("resync in mid-traffic", 20, 2);
    finish_case(80);
  endtask
  // Slots of stamp 100 are matched at edge 125 and their tag closes at edge
  // 128, so the resync at 126 drops exactly their hits, while stamps 101 to
  // 103 are decided at its edge and read out as usual
  task automatic case_resync_before_close();
    clear_plan();
    crossings = 300;
    ready_percent = 100;
    random_hits(100, 103, 300, 2, 2'b11);
    trigger_plan[119] = 1'b1;
    op_plan[126] = pixel_op(BcastResync, 0, 0, 0, 16'd0);
    op_plan[200] = pixel_op(BcastResync, 0, 0, 0, 16'd0);
    start_case("resync between decision and close", 16, 4);
    finish_case(20);
  endtask

  task automatic case_column_disable();
    clear_plan();
    crossings = 500;
    ready_percent = 80;
    random_hits(5, crossings - 40, 10, 5, 2'b11);
    random_triggers(25, crossings, 40);
    for (int n = 200; n < 260; n++) disable_plan[n] = 1'b1;
    // The builder resyncs a column when it is enabled again
    op_plan[261] = pixel_op(BcastResync, 0, 0, 0, 16'd0);
    start_case("column disabled and enabled", 20, 2);
    finish_case(80);
  endtask

  // The column is enabled again while the triggers of crossings 236 to 240
  // are open, and the builder, which passed it for them, restarts it at the
  // next tag. Their closes come after the resync and must not count for it.
  task automatic case_resync_ahead_of_closes();
    int closes_before;
    clear_plan();
    crossings = 400;
    ready_percent = 90;
    random_hits(5, crossings - 40, 10, 5, 2'b11);
    // Few enough triggers while disabled that the table never fills
    random_triggers(25, 195, 40);
    random_triggers(200, 235, 10);
    for (int n = 236; n <= 240; n++) trigger_plan[n] = 1'b1;
    random_triggers(241, crossings, 40);
    for (int n = 200; n < 241; n++) disable_plan[n] = 1'b1;
    op_plan[241] = pixel_op(BcastResync, 0, 0, 0, 16'd0);
    closes_before = passed_closes;
    restart_at_builder = 1'b1;
    start_case("resync ahead of the closes", 16, 2);
    finish_case(80);
    restart_at_builder = 1'b0;
    if (passed_closes - closes_before < 4) begin
      fail($sformatf("%0d closes came after the restart", passed_closes - closes_before));
    end
  endtask

  // With latency 40 and window 2, stamps 84 to 92 are decided only after the
  // column is enabled again and restarted at the tag of crossing 130. The
  // tags of crossings 125 to 129 were passed by the builder and close after
  // the restart, so the slots matched for them must be dropped and counted at
  // their closes, and stamp 89, which is also selected by the trigger of
  // crossing 130, must still come out for that tag.
  task automatic case_passed_slots();
    int closes_before;
    int slots_before;
    clear_plan();
    crossings = 400;
    ready_percent = 90;
    for (int core = 0; core < Cores; core++) begin
      for (int stamp = 84; stamp <= 92; stamp++) begin
        pulse(pixel_index(core, (stamp % 4) * 2, (stamp % 3) * 2 + core), stamp, 1 + stamp % 3);
      end
    end
    pulse(pixel_index(1, 7, 7), 89, 2);
    for (int n = 125; n <= 132; n++) trigger_plan[n] = 1'b1;
    for (int n = 110; n < 131; n++) disable_plan[n] = 1'b1;
    op_plan[131] = pixel_op(BcastResync, 0, 0, 0, 16'd0);
    random_hits(150, crossings - 40, 10, 5, 2'b11);
    random_triggers(160, crossings, 40);
    closes_before = passed_closes;
    slots_before = passed_slots;
    restart_at_builder = 1'b1;
    start_case("slots matched for passed tags", 40, 2);
    finish_case(80);
    restart_at_builder = 1'b0;
    if (passed_closes - closes_before != 5) begin
      fail($sformatf("%0d closes came after the restart, 5 planned", passed_closes - closes_before
           ));
    end
    if (passed_slots - slots_before < 10) begin
      fail($sformatf(
           "%0d slots matched for passed tags, at least 10 planned", passed_slots - slots_before));
    end
  endtask

  // A resync's word closes tag C, the trigger of crossing 191, and decides
  // stamp 151, whose run starts at C. With latency 40 and window 3 the run is
  // set by the triggers of crossings 191 to 193. The restart is ahead of the
  // closes (closed below zero), next to close (zero) or behind them (above
  // zero, a timeout resync with the output held so that two more tags wait).
  // In the first two the column was disabled from crossing 154 and is enabled
  // at the resync's edge, or, with disabled set, stays disabled over that edge
  // and is enabled and resynced again four crossings later. Traffic goes on
  // for more than a lap of tags, so C is taken and closed again.
  task automatic case_resync_decides_closed_tag(int closed_sign, int run, int behind, bit disabled);
    localparam int Resync = 200;
    localparam int Stamp = 151;
    localparam int FirstTrigger = 191;
    int passed_before;
    int closing_before;
    int closed;
    int sign;
    int tag;
    int first_tag;
    int expected_closing;
    int expected_passed;
    int expected_slots;
    clear_plan();
    crossings = 420;
    ready_percent = 100;

    // Ordinary events before
    pulse(pixel_index(0, 2, 2), 20, 2);
    pulse(pixel_index(1, 3, 5), 21, 1);
    trigger_plan[60] = 1'b1;
    trigger_plan[62] = 1'b1;

    // Slots of the decided stamp, in four regions of both cores
    pulse(pixel_index(0, 2, 2), Stamp, 1);
    pulse(pixel_index(0, 2, 3), Stamp, 3);
    pulse(pixel_index(0, 5, 6), Stamp, 2);
    pulse(pixel_index(1, 0, 0), Stamp, 2);
    pulse(pixel_index(1, 1, 1), Stamp, 1);
    pulse(pixel_index(1, 1, 0), Stamp, 2);
    pulse(pixel_index(1, 6, 4), Stamp, 3);
    expected_slots = 4;

    for (int offset = 0; offset < run; offset++) trigger_plan[FirstTrigger+offset] = 1'b1;
    if (closed_sign > 0) begin
      // Two earlier tags closed and held at the output
      trigger_plan[FirstTrigger-6] = 1'b1;
      trigger_plan[FirstTrigger-3] = 1'b1;
      for (int n = FirstTrigger - 11; n < Resync; n++) hold_ready_plan[n] = 1'b1;
    end else begin
      // Tags still open after C, outside the stamp's triggers
      if (closed_sign < 0 && run == 1) begin
        trigger_plan[FirstTrigger+3] = 1'b1;
        trigger_plan[FirstTrigger+4] = 1'b1;
      end
      for (int n = Stamp + 3; n < (disabled ? Resync + 4 : Resync); n++) disable_plan[n] = 1'b1;
    end
    op_plan[Resync] = pixel_op(BcastResync, 0, 0, 0, 16'd0);
    if (disabled) op_plan[Resync+4] = pixel_op(BcastResync, 0, 0, 0, 16'd0);

    // More than a lap of tags after
    for (int n = Resync + 10; n < Resync + 10 + 4 * 40; n += 4) trigger_plan[n] = 1'b1;
    random_hits(Resync + 10, crossings - 60, 10, 4, 2'b11);

    passed_before = passed_slots;
    closing_before = closing_slots;
    restart_at_builder = (closed_sign <= 0);
    restart_behind = behind;
    start_case($sformatf(
               "resync word closing the first tag of its run, closed %s, run %0d%s",
               (closed_sign < 0) ? "below zero" : ((closed_sign == 0) ? "zero" : "above zero"),
               run,
               disabled ? ", column disabled" : ""
               ), 40, 3);
    finish_case(60);
    restart_at_builder = 1'b0;
    restart_behind = 0;

    // The planned situation came about
    closed = resync_closed_at.exists(Resync) ? resync_closed_at[Resync] : 99;
    tag = resync_close_tag_at.exists(Resync) ? resync_close_tag_at[Resync] : -1;
    sign = (closed > 0) ? 1 : ((closed < 0) ? -1 : 0);
    first_tag = trigger_tag_at.exists(FirstTrigger) ? trigger_tag_at[FirstTrigger] : -1;
    if (!resync_closed_at.exists(Resync) || (sign != closed_sign)) begin
      fail($sformatf("resync of crossing %0d has closed count %0d", Resync, closed));
    end
    if ((tag < 0) || (tag != first_tag)) begin
      fail($sformatf(
           "resync of crossing %0d closes tag %0d, not the decided run's first", Resync, tag));
    end else if (tag_closes[tag] < 2) begin
      fail($sformatf("tag %0d was not taken again after the resync", tag));
    end

    // Slots decided for the closed tag, and passed tags of their runs after
    // it. In the disabled column the slots are matched for C as well, which
    // the builder passed.
    expected_closing = disabled ? 0 : expected_slots;
    expected_passed  = 0;
    if (disabled) expected_passed = expected_slots;
    else if (closed < 0)
      expected_passed = expected_slots * ((run - 1 < -closed) ? run - 1 : -closed);
    if (closing_slots - closing_before != expected_closing) begin
      fail($sformatf(
           "%0d slots decided for the resync's closed tag, %0d planned",
           closing_slots - closing_before,
           expected_closing
           ));
    end
    if (passed_slots - passed_before != expected_passed) begin
      fail($sformatf(
           "%0d slots matched for passed tags, %0d planned",
           passed_slots - passed_before,
           expected_passed
           ));
    end
    if (!dropped_count_known) fail("dropped hits not known exactly");
  endtask

  task automatic case_configuration();
    int n;
    clear_plan();
    crossings = 300;
    ready_percent = 90;
    n = 5;
    // Every pair of both cores, then read back a few
    for (int row = 0; row < 16; row++) begin
      for (int pair = 0; pair < 4; pair++) begin
        op_plan[n] = pixel_op(BcastPixWrite, row, pair, 0, 16'($urandom_range(65535)) & ~16'h1010);
        n++;
      end
    end
    for (int row = 0; row < 16; row += 3) begin
      op_plan[n] = pixel_op(BcastPixRead, row, row % 4, 0, 16'd0);
      n++;
    end
    // Mask one pixel pair through all rows and enable injection on pair 1
    op_plan[n] = pixel_op(BcastPixWrite, 0, 3, 1, 16'h1010);
    n++;
    op_plan[n] = pixel_op(BcastPixWrite, 0, 1, 1, 16'h6060);
    n++;
    op_plan[n] = pixel_op(BcastPixRead, 9, 3, 0, 16'd0);
    n++;
    // Digital injection of width 3, then an analog one
    op_plan[n+2] = pixel_op(BcastInject, 0, 0, 0, 16'hFF5A);
    op_plan[n+2].digital = 1'b1;
    op_plan[n+2].width = 4'd3;
    op_plan[n+12] = pixel_op(BcastInject, 0, 0, 0, 16'h0F0F);
    op_plan[n+20] = pixel_op(BcastInject, 0, 0, 0, 16'hFFFF);
    op_plan[n+20].digital = 1'b1;
    op_plan[n+20].width = 4'd0;
    random_hits(5, crossings - 40, 10, 4, 2'b11);
    random_triggers(30, crossings, 40);
    op_plan[n+40] = pixel_op(BcastCountRead, 0, 0, 0, 16'd0);
    op_plan[n+41] = pixel_op(BcastCountRead, 1, 0, 0, 16'd1);
    start_case("pixel configuration and counters", 20, 1);
    finish_case(60);
  endtask

  // Pixel reads pile up in the store behind a held output, which is let go at
  // each of 24 cycle offsets around the edge of the next read of that core.
  // At one of them the read arrives in the cycle the store sends.
  task automatic case_readback_release();
    int base;
    clear_plan();
    ready_percent = 100;

    // Distinct bytes in every pair of both cores
    for (int row = 0; row < 16; row++) begin
      for (int pair = 0; pair < 4; pair++) begin
        op_plan[5+row*4+pair] =
            pixel_op(BcastPixWrite, row, pair, 0, 16'($urandom_range(65535)) & ~16'h1010);
      end
    end

    // Rounds of reads 12 crossings apart, as the host can send them
    base = 80;
    for (int offset = 0; offset < 24; offset++) begin
      for (int n = base - 2; n <= base + 58; n++) hold_ready_plan[n] = 1'b1;
      if (offset <= 12) begin
        hold_cycles_plan[base+59] = offset;
      end else begin
        hold_ready_plan[base+59]  = 1'b1;
        hold_cycles_plan[base+60] = offset - 12;
      end

      // The first read and one of the top core fill the stage of the second
      // core and three reads wait in its store, so the last read never finds
      // the store full
      for (int read = 0; read < 5; read++) begin
        int row;
        int when;
        row = 8 + (offset + read) % 8;
        when = (read == 4) ? base + 59 : base - 1 + 12 * read;
        op_plan[when] = pixel_op(BcastPixRead, row, (offset + read) % 4, 0, 16'd0);
      end
      for (int read = 0; read < 2; read++) begin
        op_plan[base+5+12*read] = pixel_op(BcastPixRead, (offset + read) % 8, read, 0, 16'd0);
      end
      base += 75;
    end
    crossings = base;
    start_case("readbacks released at every offset", 20, 1);
    finish_case(40);
  endtask

  // Reads of both cores pile up behind a held output, and a disable and then a
  // resync drop what the cores still hold, which they must count
  task automatic case_readback_flush();
    clear_plan();
    ready_percent = 100;
    for (int row = 0; row < 16; row++) begin
      for (int pair = 0; pair < 4; pair++) begin
        op_plan[5+row*4+pair] =
            pixel_op(BcastPixWrite, row, pair, 0, 16'($urandom_range(65535)) & ~16'h1010);
      end
    end
    for (int n = 78; n < 232; n++) hold_ready_plan[n] = 1'b1;
    for (int read = 0; read < 10; read++) begin
      op_plan[80+12*read] = pixel_op(BcastPixRead, 8 * (read % 2) + read % 8, read % 4, 0, 16'd0);
    end
    for (int n = 210; n < 230; n++) disable_plan[n] = 1'b1;
    op_plan[231] = pixel_op(BcastResync, 0, 0, 0, 16'd0);
    for (int n = 240; n < 332; n++) hold_ready_plan[n] = 1'b1;
    for (int read = 0; read < 6; read++) begin
      op_plan[242+12*read] = pixel_op(BcastPixRead, 8 * (read % 2) + 3, read % 4, 0, 16'd0);
    end
    op_plan[320] = pixel_op(BcastResync, 0, 0, 0, 16'd0);
    crossings = 400;
    start_case("readbacks dropped by a disable and a resync", 20, 1);
    finish_case(40);
    if (reads_counted == 0) fail("no dropped readback was counted");
  endtask

  task automatic case_random(int seed_case);
    clear_plan();
    crossings = 1500;
    ready_percent = 30 + $urandom_range(70);
    random_hits(5, crossings - 60, 4 + $urandom_range(20), 8, 2'b11);
    random_triggers(20, crossings, 20 + $urandom_range(60));
    // Counter reads while hits keep arriving
    for (int n = 50; n < crossings; n += 10) begin
      op_plan[n] = pixel_op(BcastCountRead, (n / 10) % 2, 0, 0, 16'((n / 20) % 2));
    end
    start_case($sformatf("random traffic %0d", seed_case), 16 + $urandom_range(200),
               1 + $urandom_range(3));
    finish_case(300);
  endtask

  task automatic case_all_tags_waiting();
    clear_plan();
    crossings = 260;
    ready_percent = 100;
    // The output stalls while every tag closes
    random_hits(5, 100, 20, 4, 2'b11);
    for (int t = 20; t < 120; t++) trigger_plan[t] = 1'b1;
    for (int n = 20; n < 170; n++) hold_ready_plan[n] = 1'b1;
    random_triggers(180, crossings, 50);
    most_waiting_tags = 0;
    start_case("closed tags beyond the queue depth", 16, 1);
    finish_case(80);
    if (most_waiting_tags <= 16) fail("no core held more closed tags than its queue depth");
  endtask

  // The column is disabled and enabled again under a stalled output, and its
  // resync comes only after many more closes, which the builder hands over
  // without it. The cores stall on the full chain while the tags close, so
  // their count of owed tags reaches every tag and must stop there until the
  // resync replaces it. With hits in the wait, the first tags after the
  // enable come every third crossing, so the core queues take records for
  // them before they fill, and the resync drops those records and the slots
  // still matched.
  task automatic case_late_resync(int resync, int closes_planned, bit hits_in_wait);
    localparam int Enable = 180;
    int held_before;
    clear_plan();
    crossings = resync + 200;
    ready_percent = 90;

    // Ordinary traffic, all handed over before the output stalls
    random_hits(5, 110, 10, 5, 2'b11);
    random_triggers(25, 130, 40);
    for (int n = 145; n <= resync; n++) hold_ready_plan[n] = 1'b1;

    // Disabled from 150, enabled at 180
    for (int n = 150; n < Enable; n++) disable_plan[n] = 1'b1;
    for (int n = 150; n <= resync - 2; n++) hand_over_plan[n] = 1'b1;
    random_hits(150, Enable - 1, 10, 5, 2'b11);
    for (int n = 150; n < Enable; n += 2) trigger_plan[n] = 1'b1;
    if (hits_in_wait) begin
      random_hits(Enable, Enable + 40, 15, 3, 2'b11);
      random_hits(Enable + 41, resync - 30, 4, 4, 2'b11);
      for (int n = Enable; n < Enable + 60; n += 3) trigger_plan[n] = 1'b1;
      for (int n = Enable + 60; n <= resync - 8; n++) trigger_plan[n] = 1'b1;
    end else begin
      for (int n = Enable; n <= resync - 8; n++) trigger_plan[n] = 1'b1;
    end
    op_plan[resync] = pixel_op(BcastResync, 0, 0, 0, 16'd0);

    // Ordinary traffic after the resync
    random_hits(resync + 2, crossings - 40, 10, 5, 2'b11);
    random_triggers(resync + 5, crossings, 40);

    waiting_closes = 0;
    handed_over_tags = 0;
    most_waiting_tags = 0;
    held_before = closes_held;
    start_case($sformatf(
               "resync %0d crossings after the enable, output stalled%s",
               resync - Enable,
               hits_in_wait ? ", hits in the wait" : ""
               ), 20, 2);
    finish_case(80);
    $display("[%s] %0d closes in the wait, %0d tags handed over, %0d closes held back", case_name,
             waiting_closes, handed_over_tags, closes_held - held_before);

    // The planned situation came about
    if (waiting_closes <= closes_planned) begin
      fail($sformatf(
           "%0d closes between the enable and the resync, more than %0d planned",
           waiting_closes,
           closes_planned
           ));
    end
    if (closes_held == held_before) fail("no core held a close back");
    if (most_waiting_tags != NumTags) begin
      fail($sformatf("a core owed at most %0d closed tags, not %0d", most_waiting_tags, NumTags));
    end
  endtask

  // Every region of both cores holds four slots, one a crossing, that the
  // first tag selects, so neither core ends that tag while the output
  // stalls, and every other tag closes behind it. Then the trigger side
  // refuses triggers until the first done token, and no close can come that
  // the count would have to hold back. Triggers go on once the output runs.
  task automatic case_every_tag_owed();
    localparam int Stamp = 10;
    int held_before;
    int dones_before;
    clear_plan();
    crossings = 200;
    ready_percent = 100;
    for (int region = 0; region < AllRegions; region++) begin
      for (int pixel = 0; pixel < RegionPixels; pixel++) begin
        pulse(pixel_of_region(region, pixel), Stamp + pixel, 1 + (region + pixel) % 3);
      end
    end

    // Latency 16 and window 4: the trigger of crossing 29 selects stamps 10 to 13
    for (int n = Stamp + 19; n < 170; n++) trigger_plan[n] = 1'b1;
    for (int n = 20; n < 110; n++) hold_ready_plan[n] = 1'b1;
    random_hits(120, crossings - 40, 10, 5, 2'b11);

    most_waiting_tags = 0;
    most_closed_tags = 0;
    held_before = closes_held;
    dones_before = dones_checked;
    start_case("every tag closed and owed behind a stalled output", 16, 4);
    finish_case(60);
    $display("[%s] %0d tags, at most %0d closed and %0d owed by a core, %0d closes held back",
             case_name, trigger_tag_at.size(), most_closed_tags, most_waiting_tags,
             closes_held - held_before);

    if (most_waiting_tags != NumTags) begin
      fail($sformatf("a core owed at most %0d closed tags, not %0d", most_waiting_tags, NumTags));
    end
    if (closes_held != held_before) begin
      fail($sformatf("%0d closes held back in a column never disabled", closes_held - held_before));
    end
    if (most_closed_tags != NumTags) fail($sformatf("at most %0d tags closed", most_closed_tags));
    if (dones_checked - dones_before != trigger_tag_at.size()) begin
      fail($sformatf(
           "%0d done tokens for %0d tags", dones_checked - dones_before, trigger_tag_at.size()));
    end
  endtask

  task automatic case_flush();
    clear_plan();
    crossings = 400;
    ready_percent = 90;
    random_hits(5, crossings - 40, 10, 5, 2'b11);
    // The trigger table is empty when latency or window is applied
    random_triggers(25, 180, 40);
    random_triggers(270, crossings, 40);
    flush_plan[230] = 1'b1;
    start_case("flush of waiting slots", 20, 2);
    finish_case(80);
  endtask

  // Fine values
  // Pair 0 of every row selected, pair 2 only in its left pixel, so
  // selected and unselected pixels share regions
  task automatic select_pixels(int n);
    op_plan[n]   = pixel_op(BcastPixWrite, 0, 0, 1, 16'h8080);
    op_plan[n+1] = pixel_op(BcastPixWrite, 0, 2, 1, 16'h0080);
  endtask

  task automatic case_fine_cycles();
    int n;
    clear_plan();
    crossings = 200;
    ready_percent = 100;
    select_pixels(3);
    // A rise in every window cycle, two pixels of a region at different cycles
    for (int round = 0; round < 4; round++) begin
      n = 20 + 13 * round;
      for (int w = 0; w < FineCycles; w++) begin
        window_pulse(pixel_index(w / 8, w % 8, 0), n, (w + round) % FineCycles,
                     1 + 7 * w + 12 * round);
      end
      // Pulses that end before the rise the sample sees
      window_pulse(pixel_index(0, 0, 1), n, 1, 3);
      window_pulse(pixel_index(0, 0, 1), n, 9, 20);
      window_pulse(pixel_index(0, 1, 1), n, 0, 1);
      window_pulse(pixel_index(0, 1, 1), n, 2, 1);
      window_pulse(pixel_index(0, 1, 1), n, 5, 13);
      // A short pulse beside a real hit of the same region
      window_pulse(pixel_index(1, 2, 1), n, 2 + round, 3);
      window_pulse(pixel_index(1, 3, 1), n, 7, 30);
      // Selected and unselected pixels of one region
      window_pulse(pixel_index(1, 4, 4), n, 3 + round, 12);
      window_pulse(pixel_index(1, 4, 5), n, 8, 12);
      window_pulse(pixel_index(1, 5, 5), n, 1, 40);
      // A pulse across the sample, seen in the window after
      window_pulse(pixel_index(0, 6, 4), n, 11, 1);
      window_pulse(pixel_index(0, 7, 4), n, 10, 14);
      for (int t = n; t < n + 5; t++) trigger_plan[t+20] = 1'b1;
    end
    start_case("fine value in every window cycle", 20, 1);
    finish_case(60);
  endtask

  task automatic case_fine_injection();
    int n;
    clear_plan();
    crossings = 200;
    ready_percent = 100;
    // Selected and injected on pair 1, injected only on pair 3
    op_plan[3] = pixel_op(BcastPixWrite, 0, 1, 1, 16'hA0A0);
    op_plan[4] = pixel_op(BcastPixWrite, 0, 3, 1, 16'h2020);
    n = 10;
    for (int fine_phase = 0; fine_phase <= FinePhaseMax; fine_phase++) begin
      op_plan[n] =
          pixel_op(BcastInject, fine_phase, 0, 0, 16'hFF00 | 16'(8'hFF << (fine_phase % 3)));
      op_plan[n].digital = 1'b1;
      op_plan[n].width = 4'(1 + fine_phase % 3);
      trigger_plan[n+24] = 1'b1;
      // A front-end pulse before the forced rise
      if (fine_phase > 4) window_pulse(pixel_index(0, 2, 2), n, fine_phase - 4, 2);
      n += 5;
    end
    // An injection that ends the one before while it is still forced
    op_plan[n] = pixel_op(BcastInject, 3, 0, 0, 16'h0FFF);
    op_plan[n].digital = 1'b1;
    op_plan[n].width = 4'd4;
    op_plan[n+2] = pixel_op(BcastInject, 9, 0, 0, 16'hF0F0);
    op_plan[n+2].digital = 1'b1;
    op_plan[n+2].width = 4'd2;
    for (int t = n; t < n + 6; t++) trigger_plan[t+24] = 1'b1;
    start_case("fine phase of digital injection", 24, 1);
    finish_case(60);
  endtask

  // Random pulses of cycle length on a random selection, with selection and
  // mask writes, injections and late strobes in the traffic
  task automatic case_fine_random(int seed_case);
    clear_plan();
    crossings = 700;
    ready_percent = 40 + $urandom_range(60);
    for (int index = 0; index < 6; index++)
      stretch_plan[100+$urandom_range(500)] = 1 + $urandom_range(10);
    for (int row = 0; row < 16; row++) begin
      for (int pair = 0; pair < 4; pair++) begin
        op_plan[3+row*4+pair] = pixel_op(BcastPixWrite, row, pair, 0,
                                         16'($urandom_range(65535)) & ~16'h1010 | 16'h2020);
      end
    end
    for (int n = 120; n < crossings - 60; n += 7 + $urandom_range(20)) begin
      case ($urandom_range(
          3
      ))
        0:
        op_plan[n] = pixel_op(BcastPixWrite, $urandom_range(15), $urandom_range(3), 0,
                              16'($urandom_range(65535)));
        1:
        op_plan[n] = pixel_op(BcastPixWrite, 0, $urandom_range(3), 1,
                              16'($urandom_range(65535)) & ~16'h1010);
        default: begin
          op_plan[n] =
              pixel_op(BcastInject, $urandom_range(FinePhaseMax), 0, 0, 16'($urandom_range(65535)));
          op_plan[n].digital = 1'b1;
          op_plan[n].width = 4'($urandom_range(3));
        end
      endcase
    end
    for (int pixel = 0; pixel < AllPixels; pixel++) begin
      int start;
      start = 80 * CyclesPerCrossing + $urandom_range(30);
      while (start < (crossings - 50) * CyclesPerCrossing) begin
        int length;
        length = 1 + $urandom_range(($urandom_range(3) == 0) ? 6 : 60);
        cycle_pulse(pixel, start / CyclesPerCrossing, start % CyclesPerCrossing, length);
        start += length + 1 + $urandom_range(400);
      end
    end
    random_triggers(90, crossings, 30 + $urandom_range(40));
    start_case($sformatf("random fine traffic %0d", seed_case), 16 + $urandom_range(60),
               1 + $urandom_range(3));
    finish_case(100);
  endtask

  // The one selected pixel of each core is deselected while its slot is held,
  // so the capture clock stops. A long hit without a value takes the freed
  // slot, and the pixel is selected again while that slot is held. In the
  // second core a masked write restarts the clock, and the unmask gives a
  // hit with a value beside the held slot.
  task automatic case_fine_clock_restart();
    int pixel[Cores];
    int seen_before;
    clear_plan();
    crossings = 200;
    ready_percent = 100;
    for (int core = 0; core < Cores; core++) begin
      pixel[core] = pixel_index(core, 0, 0);
      op_plan[3+core] = pixel_op(BcastPixWrite, 8 * core, 0, 0, 16'h0080);
      window_pulse(pixel[core], 10 + core, $urandom_range(FineCycles - 1), CyclesPerCrossing);
      trigger_plan[10+core+30] = 1'b1;
      op_plan[13+core] = pixel_op(BcastPixWrite, 8 * core, 0, 0, 16'h000B);
      pulse(pixel[core], 70, 20);
      trigger_plan[70+30] = 1'b1;
    end
    op_plan[75] = pixel_op(BcastPixWrite, 0, 0, 0, 16'h0080);
    op_plan[76] = pixel_op(BcastPixWrite, 8, 0, 0, 16'h0090);
    op_plan[80] = pixel_op(BcastPixWrite, 8, 0, 0, 16'h0080);
    trigger_plan[81+30] = 1'b1;
    seen_before = fine_values_seen;
    start_case("capture clock restarted under a held slot", 30, 3);
    stopped_with_slot = '0;
    finish_case(60);
    if (stopped_with_slot != '1) fail("a capture clock never stopped while its slot was held");
    if (fine_values_seen == seen_before) fail("no fine value reached the output");
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    empty_latency_min = 1000000;
    empty_latency_max = 0;
    records_checked = 0;
    dones_checked = 0;
    readbacks_checked = 0;
    closes_held = 0;
    reads_counted_total = 0;
    restart_at_builder = 1'b0;
    restart_behind = 0;
    passed_closes = 0;
    closing_slots = 0;
    passed_slots = 0;
    losses_seen = 0;
    ambiguous_resolved = 0;
    fine_values_seen = 0;
    fine_values_expected = 0;
    strobe_seen = 1'b0;
    strobe_gap = 0;
    running = 1'b0;
    rst_n = 1'b1;
    column_enable = 1'b1;
    column_enable_next = 1'b1;
    crossing_stb = 1'b0;
    out_ready = 1'b0;
    bcast = '0;
    disc = '0;

    case_consecutive();
    for (int case_window = 1; case_window <= WindowMax; case_window++) case_windows(case_window);
    case_all_slots_busy();
    case_long_pulse();
    case_same_tag_twice();
    case_every_pixel();
    case_full_queue();
    case_resync();
    case_resync_before_close();
    case_column_disable();
    case_resync_ahead_of_closes();
    case_passed_slots();
    case_resync_decides_closed_tag(-1, 1, 0, 1'b0);
    case_resync_decides_closed_tag(-1, 3, 1, 1'b0);
    case_resync_decides_closed_tag(0, 1, 0, 1'b0);
    case_resync_decides_closed_tag(0, 2, 1, 1'b0);
    case_resync_decides_closed_tag(1, 1, 0, 1'b0);
    case_resync_decides_closed_tag(1, 2, 0, 1'b0);
    case_resync_decides_closed_tag(-1, 2, 0, 1'b1);
    case_flush();
    case_all_tags_waiting();
    case_every_tag_owed();
    case_late_resync(255, 40, 1'b0);
    case_late_resync(400, 128, 1'b1);
    case_configuration();
    case_readback_release();
    case_readback_flush();
    case_stamp_wrap();
    case_random(0);
    case_random(1);
    case_fine_cycles();
    case_fine_injection();
    case_fine_random(0);
    case_fine_random(1);
    case_fine_clock_restart();

    $display(
        "records %0d, done tokens %0d, readbacks %0d, losses %0d, settled by the lost count %0d",
        records_checked, dones_checked, readbacks_checked, losses_seen, ambiguous_resolved);
    $display("reads dropped and counted by a resync, a disable or a full store: %0d",
             reads_counted_total);
    $display(
        "close to done token at the second core, empty tags, no backpressure: %0d to %0d cycles",
        empty_latency_min, empty_latency_max);
    $display("fine values: %0d expected at leading edges, %0d seen in records",
             fine_values_expected, fine_values_seen);
    if ((errors == 0) && (records_checked > 0) && (dones_checked > 0) && (losses_seen > 0)
        && (readbacks_checked > 0) && (fine_values_seen > 0)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $error("core test failed");
    end
    $finish;
  end

endmodule
