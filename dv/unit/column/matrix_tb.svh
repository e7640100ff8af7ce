// Stimulus, reference and checks shared by the column and matrix testbenches.
// The including module imports nd_pkg, declares NumColumns, CoreRows,
// EdgeDelay (cycles from a column foot to its cores) and ColumnBase, the clock,
// crossing_stb, bcast and drive_disc.

localparam int unsigned CorePixels = CoreSize * CoreSize;
localparam int unsigned NumPixels = NumColumns * CoreRows * CorePixels;
localparam int unsigned DecideDelayCrossings = DecideDelay;
// Phase of the strobe at the column feet, so that the cores' edge is at phase 8
localparam int unsigned StrobePhase = (8 + 2 * CyclesPerCrossing - EdgeDelay) % CyclesPerCrossing;
localparam int unsigned OutstandingTagsMax = 12;
localparam int unsigned StartCrossing = NumColumns * 4 + 4;
localparam int unsigned CountReadInterval = 16;
localparam int unsigned HeldReadInterval = 3 * CrossingsPerSymbol;
localparam int unsigned LatencyLimit = 100;
localparam logic [RegDataWidth-1:0] HitorConfig = 16'h4040;

// Run settings
int unsigned seed;
int unsigned latency;
int unsigned window;
int unsigned traffic_crossings;
int unsigned quiet_crossings;
int unsigned hits_per_crossing;
int unsigned trigger_percent;
bit full_table_phase;

// Pixel model, index (column*CoreRows + core_row)*64 + pixel
bit disc_model[NumPixels];
bit disc_previous[NumPixels];
int unsigned high_left[NumPixels];

// Live slots of the reference, per region key (column*CoreRows + core_row)*16 + region
typedef struct {
  int stamp_crossing;
  bit selected;
  int last_serial;
  logic [RegionPixels-1:0][TotWidth-1:0] tot;
} slot_t;

slot_t live_slots[int][$];

// Triggers by serial number (the tag is the serial modulo 32)
int trigger_crossing[int];
int trigger_at[int];
int next_serial;
int current_crossing;
longint close_edge_cycle[int];

// Expected records, key (serial*64 + column)*64 + core_row, value {region, tot}
int expected_records[longint][$];
int column_serial[NumColumns];
int column_row[NumColumns];
int column_rank[NumColumns];
bit column_has_records[longint];
bit head_noted[NumColumns];

// Expected crossing sums, per crossing
bit expected_hitor[int][NumColumns];
int expected_stored[int][NumColumns];
int expected_lost[int][NumColumns];

// Per-core counters and expected readbacks, {core_row, kind, data} per column
int core_stored[NumColumns][CoreRows];
int core_lost[NumColumns][CoreRows];
int expected_readbacks[NumColumns][$];
// Reads still in the column at a resync, which may be dropped with its items
int optional_readbacks[NumColumns][$];
// Crossings whose word carried a resync, and the readbacks counted as dropped by one
bit resync_at[int];
int unsigned resync_reads_counted;
// Every read by crossing, and the reads of its core then still unanswered
int read_value_at[int];
int read_column_at[int];
int read_row_at[int];
bit read_lost_at[int];
int read_waiting_at[int];
// Core row read every HeldReadInterval crossings instead of the random reads
int held_read_row = -1;
int unsigned reads_dropped;
longint strobe_cycle_at[int];
int drop_delay_min = -1;
int drop_delay_max = -1;

// Results
int unsigned errors;
int unsigned records_checked;
int unsigned done_checked;
int unsigned sums_checked;
int unsigned readbacks_checked;
int unsigned latency_samples;
int unsigned latency_min;
int unsigned latency_max;
longint latency_total;
bit quiet_phase;
int quiet_first_serial;
bit reads_off;
bit resync_pending;
bit builder_stalled;
int unsigned resyncs_done;

// Hits the last resync may drop. Every matched slot with a record still owed
// counts at least once, and at most once per owed record, depending on how
// many of its tags the core had gathered by the resync. With one owed record
// a slot the two bounds meet.
int resync_drop_low;
int resync_drop_high;
int resync_drop_crossing = -1;
longint cycle;

task automatic fail(input string message);
  errors++;
  $error("%s", message);
endtask

function automatic int pixel_index(int column, int core_row, int pixel);
  return (column * CoreRows + core_row) * CorePixels + pixel;
endfunction

function automatic int region_of_pixel(int pixel, output int in_region);
  int row = pixel / CoreSize;
  int col = pixel % CoreSize;
  in_region = (row % RegionSize) * RegionSize + (col % RegionSize);
  return (row / RegionSize) * (CoreSize / RegionSize) + (col / RegionSize);
endfunction

// Scan rank of a region: quarter-core, then region inside the quarter-core
function automatic int scan_rank(int region);
  int region_row = region / 4;
  int region_col = region % 4;
  return ((region_row / 2) * 2 + region_col / 2) * 4 + (region_row % 2) * 2 + region_col % 2;
endfunction

function automatic longint record_key(int serial, int column, int core_row);
  return (longint'(serial) * 64 + column) * 64 + core_row;
endfunction

function automatic int lifetime();
  return int'(latency + window - 1 + DecideDelayCrossings);
endfunction

// Slots freed by a decision or by a finished readout
task automatic free_slots(input int crossing);
  foreach (live_slots[key]) begin
    int column = key / (CoreRows * CoreRegions);
    for (int index = live_slots[key].size() - 1; index >= 0; index--) begin
      slot_t slot = live_slots[key][index];
      bit decided = (crossing >= slot.stamp_crossing + lifetime());
      if ((!slot.selected && decided) ||
          (slot.selected && decided && (column_serial[column] > slot.last_serial))) begin
        live_slots[key].delete(index);
      end
    end
  end
endtask

// Hits of one crossing
// A new edge is placed only where the region surely has a free slot, counting
// a matched slot as held until its last done marker has left the column.
task automatic make_hits(input int crossing, input bit allow_edges);
  int edges_left;
  int region_edges[int];
  logic [RegionPixels-1:0][TotWidth-1:0] region_tot[int];

  for (int pixel = 0; pixel < NumPixels; pixel++) begin
    disc_previous[pixel] = disc_model[pixel];
    disc_model[pixel] = (high_left[pixel] != 0);
    if (high_left[pixel] != 0) high_left[pixel]--;
  end

  edges_left = allow_edges ? $urandom_range(hits_per_crossing, 0) : 0;
  for (int attempt = 0; attempt < 4 * hits_per_crossing && edges_left > 0; attempt++) begin
    int pixel = $urandom_range(NumPixels - 1, 0);
    int in_region;
    int region = region_of_pixel(pixel % CorePixels, in_region);
    int key = (pixel / CorePixels) * CoreRegions + region;
    int duration = $urandom_range(TotMax, 1);
    if (disc_model[pixel] || disc_previous[pixel]) continue;
    if (!region_edges.exists(key)) begin
      if (live_slots.exists(key) && live_slots[key].size() >= RegionSlots) continue;
      region_edges[key] = 0;
      region_tot[key]   = '0;
    end
    region_edges[key]++;
    region_tot[key][in_region] = TotWidth'(duration);
    disc_model[pixel] = 1'b1;
    high_left[pixel] = duration - 1;
    edges_left--;
  end

  foreach (region_tot[key]) begin
    slot_t slot;
    int column = key / (CoreRows * CoreRegions);
    int core_row = (key / CoreRegions) % CoreRows;
    slot.stamp_crossing = crossing;
    slot.selected = 1'b0;
    slot.last_serial = -1;
    slot.tot = region_tot[key];
    live_slots[key].push_back(slot);
    expected_stored[crossing][column] += region_edges[key];
    core_stored[column][core_row] += region_edges[key];
  end

  for (int column = 0; column < NumColumns; column++) begin
    bit any_high = 1'b0;
    for (int pixel = 0; pixel < CoreRows * CorePixels; pixel++) begin
      any_high |= disc_model[column*CoreRows*CorePixels+pixel];
    end
    expected_hitor[crossing][column] = any_high;
  end
endtask

// Trigger for this crossing, selecting the stamps of its window
task automatic make_trigger(input int crossing);
  int oldest = next_serial;
  int serial;
  for (int column = 0; column < NumColumns; column++) begin
    if (column_serial[column] < oldest) oldest = column_serial[column];
  end
  if (next_serial - oldest >= int'(full_table_phase ? NumTags : OutstandingTagsMax)) return;
  if (crossing < int'(StartCrossing + latency + window)) return;
  if ($urandom_range(99, 0) >= trigger_percent) return;

  serial = next_serial++;
  trigger_crossing[serial] = crossing;
  trigger_at[crossing] = serial;
  foreach (live_slots[key]) begin
    int column = key / (CoreRows * CoreRegions);
    int core_row = (key / CoreRegions) % CoreRows;
    int region = key % CoreRegions;
    for (int index = 0; index < live_slots[key].size(); index++) begin
      int stamp = live_slots[key][index].stamp_crossing;
      if (stamp >= crossing - int'(latency) - int'(window) + 1 && stamp <= crossing - int'(latency))
          begin
        int record = (region << 16) | int'(live_slots[key][index].tot);
        live_slots[key][index].selected = 1'b1;
        live_slots[key][index].last_serial = serial;
        column_has_records[record_key(serial, column, 0)] = 1'b1;
        expected_records[record_key(serial, column, core_row)].push_back(record);
      end
    end
  end
endtask

// Broadcast word in force at the edge of this crossing
function automatic nd_bcast_t make_bcast(input int crossing, input nd_bcast_op_t op);
  nd_bcast_t word = '0;
  int decide = crossing - lifetime();
  word.stamp = StampWidth'(crossing);
  if (decide >= 0) begin
    int first = -1;
    int count = 0;
    word.decide_valid = 1'b1;
    word.decide_stamp = StampWidth'(decide);
    for (
        int trigger = decide + int'(latency); trigger < decide + int'(latency + window); trigger++
    ) begin
      if (trigger_at.exists(trigger)) begin
        if (first < 0) first = trigger_at[trigger];
        count++;
      end
    end
    if (count != 0) begin
      word.first_tag = TagWidth'(first);
      word.tag_count = TagCountWidth'(count);
    end
  end
  if (trigger_at.exists(crossing - int'(window) + 1 - int'(DecideDelayCrossings))) begin
    word.close_valid = 1'b1;
    word.close_tag   = TagWidth'(trigger_at[crossing-int'(window)+1-int'(DecideDelayCrossings)]);
  end
  word.op = op;
  return word;
endfunction

function automatic void resync_drop_bounds(input int column);
  resync_drop_low  = 0;
  resync_drop_high = 0;
  foreach (live_slots[key]) begin
    int core_row = (key / CoreRegions) % CoreRows;
    int region = key % CoreRegions;
    if (key / (CoreRows * CoreRegions) != column) continue;
    foreach (live_slots[key][index]) begin
      slot_t slot = live_slots[key][index];
      int hits = 0;
      int owed = 0;
      int value = (region << 16) | int'(slot.tot);
      if (!slot.selected) continue;
      for (int pixel = 0; pixel < int'(RegionPixels); pixel++) hits += int'(slot.tot[pixel] != '0);
      for (
          int trigger = slot.stamp_crossing + int'(latency);
          trigger < slot.stamp_crossing + int'(latency + window);
          trigger++
      ) begin
        longint record;
        bit found = 1'b0;
        if (!trigger_at.exists(trigger) || (trigger_at[trigger] < column_serial[column])) continue;
        record = record_key(trigger_at[trigger], column, core_row);
        if (!expected_records.exists(record)) continue;
        foreach (expected_records[record][item]) found |= (expected_records[record][item] == value);
        owed += int'(found);
      end
      if (owed == 0) continue;
      resync_drop_low += hits;
      resync_drop_high += hits * owed;
    end
  end
endfunction

// Operation of the broadcast word: pixel configuration first, then counter reads
function automatic nd_bcast_op_t make_op(input int crossing);
  nd_bcast_op_t op = '0;
  int config_index = crossing - 2;
  if (config_index >= 0 && config_index < NumColumns * 4) begin
    op.op = BcastPixWrite;
    op.column = CoreColWidth'(ColumnBase + config_index / 4);
    op.pair = 2'(config_index % 4);
    op.all_rows = 1'b1;
    op.data = HitorConfig;
  end else if (resync_pending) begin
    // Every tag from the restart on has closed, so each comes back as an empty done marker
    int restart = column_serial[0];
    int closed = 0;
    nd_resync_data_t resync_data = '0;
    for (int serial = restart; serial < next_serial; serial++) begin
      if (trigger_crossing[serial] <= crossing - int'(window) + 1 - int'(DecideDelayCrossings)) begin
        closed++;
      end
    end
    if (closed != next_serial - restart) begin
      errors++;
      $error("resync before every tag has closed");
    end
    resync_data.restart_tag = TagWidth'(restart);
    resync_data.closed = ClosedCountWidth'(closed);
    op.op = BcastResync;
    op.column = CoreColWidth'(ColumnBase);
    op.data = resync_data;
    resync_drop_bounds(0);
    resync_drop_crossing = crossing;
    resync_at[crossing]  = 1'b1;
    $display("resync at crossing %0d, restart tag %0d, %0d tags closed, %0d to %0d hits to drop",
             crossing, restart % NumTags, closed, resync_drop_low, resync_drop_high);
    for (int serial = restart; serial < next_serial; serial++) begin
      for (int core_row = 0; core_row < CoreRows; core_row++) begin
        expected_records.delete(record_key(serial, 0, core_row));
      end
    end
    while (expected_readbacks[0].size() != 0) begin
      optional_readbacks[0].push_back(expected_readbacks[0].pop_front());
    end
    resync_pending = 1'b0;
    resyncs_done++;
  end else if ((held_read_row >= 0) ? ((crossing % HeldReadInterval) == 0) :
               (!reads_off && crossing > int'(StartCrossing) && (crossing % CountReadInterval) == 0))
      begin
    int column = $urandom_range(NumColumns - 1, 0);
    int core_row = (held_read_row >= 0) ? held_read_row : $urandom_range(CoreRows - 1, 0);
    bit lost = $urandom_range(1, 0);
    // The word is built before the hits of the crossing ahead of it are made,
    // so the count is filled in when they are (fill_read)
    int value = (core_row << 20) | (3 << 16) | (crossing & 16'hFFFF);
    read_lost_at[crossing] = lost;
    read_row_at[crossing] = core_row;
    op.op = BcastCountRead;
    op.column = CoreColWidth'(ColumnBase + column);
    op.row = PixelRowWidth'(core_row);
    op.data = RegDataWidth'(lost);
    read_value_at[crossing] = value;
    read_column_at[crossing] = column;
    read_waiting_at[crossing] = 0;
    foreach (expected_readbacks[column][index]) begin
      if ((expected_readbacks[column][index] >> 20) == core_row) read_waiting_at[crossing]++;
    end
    expected_readbacks[column].push_back(value);
  end
  return op;
endfunction

// Count of a read, once the hits of every crossing before its own are made
task automatic fill_read(input int crossing);
  int column;
  int core_row;
  int count;
  int value;
  if (!read_row_at.exists(crossing)) return;
  column = read_column_at[crossing];
  core_row = read_row_at[crossing];
  count = read_lost_at[crossing] ? core_lost[column][core_row] : core_stored[column][core_row];
  value = (core_row << 20) | ((read_lost_at[crossing] ? 2 : 1) << 16) | (count & 16'hFFFF);
  foreach (expected_readbacks[column][index]) begin
    if (expected_readbacks[column][index] == read_value_at[crossing]) begin
      expected_readbacks[column][index] = value;
    end
  end
  foreach (optional_readbacks[column][index]) begin
    if (optional_readbacks[column][index] == read_value_at[crossing]) begin
      optional_readbacks[column][index] = value;
    end
  end
  read_value_at[crossing] = value;
  read_row_at.delete(crossing);
endtask

// Items at the head of one end-of-column buffer
task automatic check_item(input int column, input nd_chain_item_t item);
  int serial = column_serial[column];
  head_noted[column] = 1'b0;
  if (!close_edge_cycle.exists(serial) || (cycle <= close_edge_cycle[serial])) begin
    fail($sformatf("column %0d: %s for tag %0d before it closed", column, item.kind.name(), item.tag
         ));
    return;
  end
  if (item.tag != TagWidth'(serial)) begin
    fail($sformatf(
         "column %0d: %s for tag %0d, expected tag %0d",
         column,
         item.kind.name(),
         item.tag,
         serial % NumTags
         ));
    return;
  end
  if (item.kind == ItemDone) begin
    for (int core_row = 0; core_row < CoreRows; core_row++) begin
      longint key = record_key(serial, column, core_row);
      if (expected_records.exists(key) && expected_records[key].size() != 0) begin
        fail($sformatf(
             "column %0d tag %0d: done marker with %0d records of core row %0d missing",
             column,
             item.tag,
             expected_records[key].size(),
             core_row
             ));
      end
    end
    done_checked++;
    column_serial[column]++;
    column_row[column]  = 0;
    column_rank[column] = 0;
  end else if (item.kind == ItemRecord) begin
    int found = -1;
    int value = (int'(item.region) << 16) | int'(item.tot);
    longint key = record_key(serial, column, item.core_row);
    if (item.core_row < column_row[column]) begin
      fail($sformatf(
           "column %0d tag %0d: record of core row %0d after core row %0d",
           column,
           item.tag,
           item.core_row,
           column_row[column]
           ));
    end
    for (int core_row = column_row[column]; core_row < int'(item.core_row); core_row++) begin
      longint earlier = record_key(serial, column, core_row);
      if (expected_records.exists(earlier) && expected_records[earlier].size() != 0) begin
        fail($sformatf(
             "column %0d tag %0d: core row %0d started with core row %0d unfinished",
             column,
             item.tag,
             item.core_row,
             core_row
             ));
        expected_records[earlier].delete();
      end
    end
    if (item.core_row != column_row[column]) column_rank[column] = 0;
    column_row[column] = item.core_row;
    if (scan_rank(item.region) < column_rank[column]) begin
      fail($sformatf(
           "column %0d tag %0d core row %0d: region %0d out of scan order",
           column,
           item.tag,
           item.core_row,
           item.region
           ));
    end
    column_rank[column] = scan_rank(item.region);
    if (expected_records.exists(key)) begin
      for (int index = 0; index < expected_records[key].size(); index++) begin
        if (expected_records[key][index] == value) begin
          found = index;
          break;
        end
      end
    end
    if (found < 0) begin
      fail($sformatf(
           "column %0d tag %0d: unexpected record core row %0d region %0d tot %h",
           column,
           item.tag,
           item.core_row,
           item.region,
           item.tot
           ));
    end else begin
      expected_records[key].delete(found);
      records_checked++;
    end
  end else begin
    fail($sformatf("column %0d: readback item at the builder head", column));
  end
endtask

task automatic check_readback(input int column, input nd_chain_item_t item);
  int value = (int'(item.core_row) << 20) | (int'(item.tag[1:0]) << 16) | int'(item.tot);
  if (item.kind != ItemReadback) begin
    fail($sformatf("column %0d: %s on the readback port", column, item.kind.name()));
  end else begin
    // Reads of different cores may overtake one another in the chain, so the
    // oldest read of the same core is the one that must come back
    int found = -1;
    for (int index = 0; index < expected_readbacks[column].size(); index++) begin
      if ((expected_readbacks[column][index] >> 20) == int'(item.core_row)) begin
        found = index;
        break;
      end
    end
    if (found < 0) begin
      for (int index = 0; index < optional_readbacks[column].size(); index++) begin
        if (optional_readbacks[column][index] == value) begin
          found = index;
          break;
        end
      end
      if (found < 0) begin
        fail($sformatf("column %0d: unexpected readback %h", column, value));
      end else begin
        optional_readbacks[column].delete(found);
        readbacks_checked++;
      end
    end else if (value != expected_readbacks[column][found]) begin
      fail($sformatf(
           "column %0d: readback %h, expected %h", column, value, expected_readbacks[column][found]
           ));
      expected_readbacks[column].delete(found);
    end else begin
      expected_readbacks[column].delete(found);
      readbacks_checked++;
    end
  end
endtask

// Drop flag of the crossing sums
// The flag comes with the sums of the crossing whose word carried the read,
// before the next read of that core, so the dropped read is the newest one of
// its core still waiting. A core may drop a read only when its store is full,
// so at least ReadbackStoreDepth earlier reads of that core must be unanswered.
task automatic check_drop(input int stamp, input int column, input int count);
  int crossing = -1;
  int core_row;
  for (int candidate = current_crossing; candidate >= 0; candidate--) begin
    if ((candidate % (1 << StampWidth)) == stamp) begin
      crossing = candidate;
      break;
    end
  end
  // A resync drops the readbacks held in the cores, which are checked at the end
  if (resync_at.exists(crossing)) begin
    resync_reads_counted += count;
    return;
  end
  if (count != 1) begin
    fail($sformatf("column %0d: %0d reads dropped in crossing %0d", column, count, crossing));
  end
  if (!read_value_at.exists(crossing) || (read_column_at[crossing] != column)) begin
    fail($sformatf(
         "column %0d: read dropped in crossing %0d, which carried no read of it", column, crossing
         ));
    return;
  end
  if (read_waiting_at[crossing] < int'(ReadbackStoreDepth)) begin
    fail($sformatf(
         "column %0d: read of crossing %0d dropped with %0d earlier reads of its core waiting",
         column,
         crossing,
         read_waiting_at[crossing]
         ));
  end
  core_row = read_value_at[crossing] >> 20;
  for (int index = expected_readbacks[column].size() - 1; index >= 0; index--) begin
    if ((expected_readbacks[column][index] >> 20) == core_row) begin
      if (expected_readbacks[column][index] != read_value_at[crossing]) begin
        fail($sformatf(
             "column %0d: read of crossing %0d dropped, but it is not the newest waiting",
             column,
             crossing
             ));
      end
      expected_readbacks[column].delete(index);
      reads_dropped++;
      if (strobe_cycle_at.exists(crossing)) begin
        int delay = int'(cycle - strobe_cycle_at[crossing]);
        if (drop_delay_min < 0 || delay < drop_delay_min) drop_delay_min = delay;
        if (delay > drop_delay_max) drop_delay_max = delay;
      end
      return;
    end
  end
  fail($sformatf("column %0d: read of crossing %0d dropped after it was answered", column, crossing
       ));
endtask

task automatic check_sums(input int stamp, input int column_first, input int column_count,
                          input bit hitor, input int stored, input int lost);
  int crossing = -1;
  bit expected_or = 1'b0;
  int expected_sum = 0;
  int expected_loss = 0;
  // The newest crossing with this stamp
  for (int candidate = current_crossing; candidate >= 0; candidate--) begin
    if ((candidate % (1 << StampWidth)) == stamp) begin
      crossing = candidate;
      break;
    end
  end
  if (crossing < int'(StartCrossing)) return;
  for (int column = column_first; column < column_first + column_count; column++) begin
    if (expected_hitor.exists(crossing)) expected_or |= expected_hitor[crossing][column];
    if (expected_stored.exists(crossing)) expected_sum += expected_stored[crossing][column];
    if (expected_lost.exists(crossing)) expected_loss += expected_lost[crossing][column];
  end
  if ((hitor !== expected_or) || (stored != expected_sum) || (lost != expected_loss)) begin
    fail($sformatf(
         "crossing %0d columns %0d+%0d: hitor %0d stored %0d lost %0d, expected %0d %0d %0d",
         crossing,
         column_first,
         column_count,
         hitor,
         stored,
         lost,
         expected_or,
         expected_sum,
         expected_loss
         ));
  end else begin
    sums_checked++;
  end
endtask

// Stimulus, one crossing at a time, inputs changed between clock edges
task automatic drive_crossings(input int first, input int last, input bit edges,
                               input bit triggers);
  for (int crossing = first; crossing <= last; crossing++) begin
    for (int phase = 0; phase < int'(CyclesPerCrossing); phase++) begin
      @(negedge clk);
      if (phase == 0) begin
        current_crossing = crossing;
        for (int column = 0; column < NumColumns; column++) begin
          expected_stored[crossing][column] = 0;
          expected_lost[crossing][column]   = 0;
        end
        free_slots(crossing);
        make_hits(crossing, edges && (crossing >= int'(StartCrossing)));
        fill_read(crossing + 1);
        if (triggers) make_trigger(crossing);
        drive_disc();
      end
      // The word goes in with its strobe two crossings ahead, as from the
      // periphery. The cores keep it and apply it EdgeDelay cycles after the
      // next strobe, at phase 8 of its crossing.
      crossing_stb = (phase == StrobePhase);
      if (phase == StrobePhase) begin
        int closing = crossing + 2 - int'(window) + 1 - int'(DecideDelayCrossings);
        strobe_cycle_at[crossing+1] = cycle;
        bcast = make_bcast(crossing + 2, make_op(crossing + 2));
        if (trigger_at.exists(closing)) begin
          close_edge_cycle[trigger_at[closing]] = cycle + CyclesPerCrossing + EdgeDelay;
        end
      end
    end
  end
endtask

// Close-to-done latency of an empty column, taken when the done marker reaches
// the head of an end-of-column buffer
task automatic note_head(input int column, input nd_chain_item_t item);
  int serial = column_serial[column];
  longint latency_cycles;
  if (head_noted[column]) return;
  head_noted[column] = 1'b1;
  if (!quiet_phase || serial < quiet_first_serial) return;
  if (item.kind != ItemDone || !close_edge_cycle.exists(serial)) return;
  if (column_has_records.exists(record_key(serial, column, 0))) return;
  latency_cycles = cycle - close_edge_cycle[serial];
  if (latency_cycles >= LatencyLimit) begin
    fail($sformatf(
         "column %0d tag %0d: done marker %0d cycles after the close",
         column,
         serial % NumTags,
         latency_cycles
         ));
  end
  latency_samples++;
  latency_total += latency_cycles;
  if (latency_samples == 1 || latency_cycles < latency_min) latency_min = int'(latency_cycles);
  if (latency_cycles > latency_max) latency_max = int'(latency_cycles);
endtask

function automatic bit all_done();
  for (int column = 0; column < NumColumns; column++) begin
    if (column_serial[column] != next_serial) return 1'b0;
  end
  return 1'b1;
endfunction

task automatic report_results();
  for (int column = 0; column < NumColumns; column++) begin
    if (expected_readbacks[column].size() != 0) begin
      fail($sformatf(
           "column %0d: %0d readbacks never arrived", column, expected_readbacks[column].size()));
      foreach (expected_readbacks[column][index]) begin
        $display("  missing readback %h", expected_readbacks[column][index]);
      end
    end
  end
  $display(
      "triggers %0d, records %0d, done markers %0d, sums %0d, readbacks %0d, reads dropped %0d, resyncs %0d",
      next_serial, records_checked, done_checked, sums_checked, readbacks_checked, reads_dropped,
      resyncs_done);
  if (reads_dropped != 0) begin
    $display("dropped-read flag %0d to %0d cycles after the strobe of its crossing",
             drop_delay_min, drop_delay_max);
  end
  // Every read in flight at a resync is answered or counted
  begin
    int unsigned unanswered = 0;
    for (int column = 0; column < NumColumns; column++) begin
      unanswered += optional_readbacks[column].size();
    end
    $display("%0d reads in flight at a resync went unanswered, %0d counted as dropped", unanswered,
             resync_reads_counted);
    if (unanswered != resync_reads_counted) begin
      fail($sformatf(
           "%0d reads in flight at a resync went unanswered, but %0d were counted",
           unanswered,
           resync_reads_counted
           ));
    end
  end
  if (latency_samples != 0) begin
    $display(
        "close to done marker at the buffer head, empty column: min %0d max %0d mean %0.1f cycles over %0d tags",
        latency_min, latency_max, real'(latency_total) / latency_samples, latency_samples);
  end
  if (records_checked == 0 || done_checked == 0 || sums_checked == 0 || readbacks_checked == 0 ||
      latency_samples == 0) begin
    fail("a class of checks was never made");
  end
  if (errors == 0) begin
    $display("TEST PASSED");
  end else begin
    $display("TEST FAILED with %0d errors", errors);
  end
  $finish;
endtask
