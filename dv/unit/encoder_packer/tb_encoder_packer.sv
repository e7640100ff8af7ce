// Encoder, packer and payload buffer against a decoder written from the data format

module tb_encoder_packer;

  import nd_pkg::*;
  import nd_reg_pkg::*;

  localparam int unsigned NumEvents = 800;
  localparam longint unsigned WatchdogCycles = 1000000;
  localparam int unsigned StallPhaseCycles = 30000;
  localparam int unsigned ColumnsUsed = 50;
  localparam int unsigned RowsUsed = 384;
  localparam logic [63:0] ExamplePayload0 = 64'h800E4C1230760814;
  localparam logic [63:0] ExamplePayload1 = 64'h2300000000000000;
  // The same event with fine_time on in stream 1, the hit at fine value 5 in
  // the window's first crossing, worked by hand from the data format
  localparam logic [63:0] FineExamplePayload0 = 64'h8E0CC982460EC102;
  localparam logic [63:0] FineExamplePayload1 = 64'h4465400000000000;
  // The first example again with source_field on in stream 2, worked by hand
  // from the data format: source 0 after the new-stream bit, the four-bit
  // header extension, and 44 and 61 stream bits in the two payloads
  localparam logic [63:0] SourceExamplePayload0 = 64'h8583193048C1D820;
  localparam logic [63:0] SourceExamplePayload1 = 64'h0A23000000000000;

  // Hit key: pixel row, pixel column, ToT, crossing in the window, value
  // present, fine value. The last three are 0 with fine_time off.
  typedef logic [28:0] hit_key_t;

  function automatic hit_key_t hit_key(input int unsigned row, input int unsigned col,
                                       input logic [TotWidth-1:0] tot,
                                       input logic [StampLowWidth-1:0] crossing,
                                       input logic [FineWidth-1:0] fine, input bit fine_time);
    bit present;
    present = fine_time && (fine < FineWidth'(12));
    return {9'(row), 9'(col), tot, fine_time ? crossing : 2'd0, 1'(present), present ? fine : 4'd0};
  endfunction

  class expected_item;
    bit is_event;
    nd_out_mode_t mode;
    logic [ExtTagWidth-1:0] ext_tag;
    logic self_trigger;
    logic [BcidWidth-1:0] bcid;
    logic [L1idWidth-1:0] l1id;
    hit_key_t hits[$];
    int unsigned records;
    logic [CoreColWidth-1:0] timeouts[$];
    logic [L1idWidth-1:0] first_l1id;
    logic [RejectCountWidth-1:0] count;
  endclass

  logic clk;
  logic rst_n;
  int unsigned errors;
  int unsigned checks;
  longint unsigned cycle;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endtask

  // Clock, reset and watchdog
  initial begin
    clk = 1'b0;
    forever #1.0 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog: %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Units under test
  logic encoder_valid;
  logic encoder_ready;
  nd_build_item_t encoder_item;
  nd_out_mode_t mode;
  logic field_valid;
  logic field_ready;
  nd_field_t field;
  logic [7:0] stream_events;
  logic packer_valid;
  logic packer_ready;
  nd_payload_t packer_payload;
  logic buffer_empty;
  logic packer_idle;
  logic packer_idle_q;
  logic buffer_full;
  logic out_valid;
  logic out_ready;
  nd_payload_t out_payload;

  nd_hitmap_encoder u_encoder (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (encoder_valid),
      .in_ready_o (encoder_ready),
      .in_item_i  (encoder_item),
      .mode_i     (mode),
      .out_valid_o(field_valid),
      .out_ready_i(field_ready),
      .out_field_o(field)
  );

  nd_stream_packer u_packer (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .in_valid_i     (field_valid),
      .in_ready_o     (field_ready),
      .in_field_i     (field),
      .stream_events_i(stream_events),
      .buffer_empty_i (buffer_empty),
      .out_valid_o    (packer_valid),
      .out_ready_i    (packer_ready),
      .out_payload_o  (packer_payload),
      .idle_o         (packer_idle)
  );

  nd_payload_buffer u_buffer (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .in_valid_i   (packer_valid),
      .in_ready_o   (packer_ready),
      .in_payload_i (packer_payload),
      .out_valid_o  (out_valid),
      .out_ready_i  (out_ready),
      .out_payload_o(out_payload),
      .empty_o      (buffer_empty),
      .full_o       (buffer_full)
  );

  // Stimulus queues
  nd_build_item_t drive_q[$];
  nd_out_mode_t drive_mode_q[$];
  expected_item expected_q[$];
  int unsigned input_gap_percent;
  bit line_shapes;
  bit dense_quarters;
  int unsigned ready_percent;
  bit hold_output;

  // Region of a pixel, as the builder delivers it
  function automatic logic [RegionIndexWidth-1:0] region_of(input int unsigned row,
                                                            input int unsigned col);
    return RegionIndexWidth'((((row % 8) / 2) * 4) + ((col % 8) / 2));
  endfunction

  function automatic nd_out_mode_t random_mode();
    nd_out_mode_t result;
    int unsigned  lanes;
    lanes = $urandom_range(2);
    result.lanes = nd_lane_code_e'(lanes);
    result.raw_map = ($urandom_range(99) < 30);
    result.tot_off = ($urandom_range(99) < 25);
    result.prefix_table = 3'($urandom_range(7));
    result.bcid_enable = 1'($urandom_range(1));
    result.l1id_enable = 1'($urandom_range(1));
    result.fine_time = ($urandom_range(99) < 40);
    result.source_field = ($urandom_range(99) < 35);
    return result;
  endfunction

  function automatic nd_build_item_t blank_item(input nd_build_kind_e kind);
    nd_build_item_t item;
    item = '0;
    item.kind = kind;
    return item;
  endfunction

  // Stamp bits and fine values of a region record: its crossing is often the
  // event's main one, so records of one quarter-core still merge. Pixels
  // without a hit get any code, which the encoder must ignore.
  function automatic void random_fine(inout nd_build_item_t item, input int unsigned window,
                                      input logic [StampLowWidth-1:0] window_start,
                                      input logic [StampLowWidth-1:0] main_crossing);
    logic [StampLowWidth-1:0] crossing;
    crossing = (dense_quarters || ($urandom_range(99) < 70)) ? main_crossing :
        StampLowWidth'($urandom_range(window - 1));
    item.stamp_low = window_start + crossing;
    for (int unsigned pixel = 0; pixel < RegionPixels; pixel++) begin
      item.fine[pixel] = ($urandom_range(99) < (dense_quarters ? 95 : 60)) ?
          FineWidth'($urandom_range(11)) : FineWidth'($urandom_range(15, 12));
    end
  endfunction

  // One event in builder order: columns ascending, then core rows, quarter-cores
  // TL, TR, BL, BR, regions (0,0), (0,1), (1,0), (1,1), then slots
  task automatic add_event(input nd_out_mode_t event_mode);
    expected_item expected;
    nd_build_item_t item;
    int unsigned columns[$];
    int unsigned column_count;
    int unsigned window;
    logic [StampLowWidth-1:0] window_start;
    logic [StampLowWidth-1:0] main_crossing;
    logic [StampLowWidth-1:0] crossings[$];
    bit open_record;
    logic [CoreColWidth-1:0] open_column;
    logic [QuarterRowWidth-1:0] open_row;
    logic open_half;
    logic [3:0] open_regions;
    logic [StampLowWidth-1:0] open_crossing;
    expected = new();
    expected.is_event = 1'b1;
    expected.mode = event_mode;
    expected.ext_tag = ExtTagWidth'($urandom);
    expected.self_trigger = 1'($urandom_range(1));
    expected.bcid = BcidWidth'($urandom);
    expected.l1id = L1idWidth'($urandom);

    item = blank_item(BuildHeader);
    item.entry.ext_tag = expected.ext_tag;
    item.entry.self_trigger = expected.self_trigger;
    item.entry.bcid = expected.bcid;
    item.entry.l1id = expected.l1id;
    item.entry.reject_count = 16'($urandom);
    window = $urandom_range(WindowMax, 1);
    window_start = StampLowWidth'($urandom);
    main_crossing = StampLowWidth'($urandom_range(window - 1));
    item.entry.window_start = window_start;
    drive_q.push_back(item);
    drive_mode_q.push_back(event_mode);

    column_count = ($urandom_range(99) < 10) ? 0 : $urandom_range(6, 1);
    if ($urandom_range(1) == 1) begin
      int unsigned start;
      start = $urandom_range(ColumnsUsed - column_count);
      for (int unsigned index = 0; index < column_count; index++) begin
        columns.push_back(start + index);
      end
    end else begin
      for (int unsigned index = 0; index < column_count; index++) begin
        int unsigned column;
        column = $urandom_range(ColumnsUsed - 1);
        if (!(column inside {columns})) begin
          columns.push_back(column);
        end
      end
    end
    columns.sort();

    foreach (columns[index]) begin
      logic [TotWidth-1:0] tots[int unsigned];
      nd_build_item_t records[$];
      int unsigned clusters;
      int unsigned column;
      int unsigned kept;
      column   = columns[index];

      // Clusters grown from a seed pixel, kept inside the column
      clusters = $urandom_range(4, 1);
      for (int unsigned cluster = 0; cluster < clusters; cluster++) begin
        int unsigned row;
        int unsigned col;
        int unsigned size;
        bit line;
        row  = $urandom_range(RowsUsed - 1);
        col  = column * 8 + $urandom_range(7);
        size = line_shapes ? $urandom_range(24, 8) : $urandom_range(6, 1);
        line = line_shapes || ($urandom_range(99) < 15);
        if (dense_quarters) begin
          row = $urandom_range(RowsUsed / 4 - 1) * 4;
          col = column * 8 + $urandom_range(1) * 4;
          for (int unsigned pixel = 0; pixel < 16; pixel++) begin
            tots[(row+pixel/4)*1024+col+pixel%4] = TotWidth'($urandom_range(TotMax, 1));
          end
          size = 0;
        end
        for (int unsigned step = 0; step < size; step++) begin
          tots[row*1024+col] = TotWidth'($urandom_range(TotMax, 1));
          if (line) begin
            row = (row + 1 < RowsUsed) ? row + 1 : row;
          end else begin
            case ($urandom_range(
                3
            ))
              0: row = (row + 1 < RowsUsed) ? row + 1 : row;
              1: row = (row > 0) ? row - 1 : row;
              2: col = (col % 8 != 7) ? col + 1 : col;
              default: col = (col % 8 != 0) ? col - 1 : col;
            endcase
          end
        end
      end

      // Records in scan order, some regions twice
      for (int unsigned core_row = 0; core_row < RowsUsed / 8; core_row++) begin
        for (int unsigned quarter = 0; quarter < 4; quarter++) begin
          for (int unsigned local_region = 0; local_region < 4; local_region++) begin
            int unsigned region_row;
            int unsigned region_col;
            logic [RegionPixels-1:0][TotWidth-1:0] region_tot;
            region_row = (quarter / 2) * 2 + local_region / 2;
            region_col = (quarter % 2) * 2 + local_region % 2;
            region_tot = '0;
            for (int unsigned pixel = 0; pixel < RegionPixels; pixel++) begin
              int unsigned row;
              int unsigned col;
              row = core_row * 8 + region_row * 2 + pixel / 2;
              col = column * 8 + region_col * 2 + pixel % 2;
              if (tots.exists(row * 1024 + col)) begin
                region_tot[pixel] = tots[row*1024+col];
              end
            end
            if (region_tot != '0) begin
              item = blank_item(BuildRecord);
              item.column = CoreColWidth'(column);
              item.core_row = CoreRowWidth'(core_row);
              item.region = RegionIndexWidth'(region_row * 4 + region_col);
              item.tot = region_tot;
              random_fine(item, window, window_start, main_crossing);
              records.push_back(item);
              if ($urandom_range(99) < 15) begin
                for (int unsigned pixel = 0; pixel < RegionPixels; pixel++) begin
                  item.tot[pixel] = ($urandom_range(1) == 1) ?
                      TotWidth'($urandom_range(TotMax, 1)) : '0;
                end
                if (item.tot == '0) begin
                  item.tot[$urandom_range(3)] = TotWidth'($urandom_range(TotMax, 1));
                end
                random_fine(item, window, window_start, main_crossing);
                records.push_back(item);
              end
            end
          end
        end
      end

      // A timed-out column keeps the records before the timeout
      kept = records.size();
      if ($urandom_range(99) < 8) begin
        kept = $urandom_range(records.size());
      end
      for (int unsigned record = 0; record < kept; record++) begin
        logic [StampLowWidth-1:0] crossing;
        logic [QuarterRowWidth-1:0] quarter_row;
        logic half;
        int unsigned region_in_quarter;
        drive_q.push_back(records[record]);
        drive_mode_q.push_back(event_mode);
        crossing = records[record].stamp_low - window_start;
        for (int unsigned pixel = 0; pixel < RegionPixels; pixel++) begin
          if (records[record].tot[pixel] != '0) begin
            int unsigned row;
            int unsigned col;
            row = int'(records[record].core_row) * 8 + (int'(records[record].region) / 4) * 2 + pixel / 2;
            col = int'(records[record].column) * 8 + (int'(records[record].region) % 4) * 2 + pixel % 2;
            expected.hits.push_back(hit_key(
                                    row,
                                    col,
                                    (event_mode.tot_off ? 4'd0 : records[record].tot[pixel]),
                                    crossing,
                                    records[record].fine[pixel],
                                    event_mode.fine_time
                                    ));
          end
        end

        // Quarter-core records: consecutive regions of one quarter-core share
        // one until a region repeats or, with fine_time, the crossing changes
        quarter_row = QuarterRowWidth'(int'(records[record].core_row) * 2
                                       + int'(records[record].region) / 8);
        half = ((int'(records[record].region) % 4) >= 2);
        region_in_quarter = ((int'(records[record].region) / 4) % 2) * 2
            + int'(records[record].region) % 2;
        if (open_record && (open_column == records[record].column) && (open_row == quarter_row)
            && (open_half == half) && !open_regions[region_in_quarter]
            && (!event_mode.fine_time || (open_crossing == crossing))) begin
          open_regions[region_in_quarter] = 1'b1;
        end else begin
          expected.records++;
          open_record = 1'b1;
          open_column = records[record].column;
          open_row = quarter_row;
          open_half = half;
          open_regions = '0;
          open_regions[region_in_quarter] = 1'b1;
          open_crossing = crossing;
        end
      end
      if (kept != records.size()) begin
        item = blank_item(BuildTimeout);
        item.column = CoreColWidth'(column);
        drive_q.push_back(item);
        drive_mode_q.push_back(event_mode);
        expected.timeouts.push_back(CoreColWidth'(column));
        open_record = 1'b0;
      end
    end

    drive_q.push_back(blank_item(BuildEnd));
    drive_mode_q.push_back(event_mode);
    expected_q.push_back(expected);
  endtask

  task automatic add_marker();
    expected_item   expected;
    nd_build_item_t item;
    expected = new();
    expected.is_event = 1'b0;
    expected.first_l1id = L1idWidth'($urandom);
    expected.count = RejectCountWidth'($urandom_range(65535, 1));
    item = blank_item(BuildMarker);
    item.marker.first_l1id = expected.first_l1id;
    item.marker.count = expected.count;
    drive_q.push_back(item);
    drive_mode_q.push_back(random_mode());
    expected_q.push_back(expected);
  endtask

  // The worked example of the data format
  task automatic add_example();
    expected_item   expected;
    nd_build_item_t item;
    expected = new();
    expected.is_event = 1'b1;
    expected.mode = ResetOutputMode;
    expected.ext_tag = 7'b0010011;
    expected.self_trigger = 1'b0;
    expected.bcid = 12'h123;
    expected.l1id = 8'd7;
    expected.hits.push_back(hit_key(5, 10, 4'd3, 2'd0, 4'd0, 1'b0));
    expected.records = 1;
    item = blank_item(BuildHeader);
    item.entry.ext_tag = expected.ext_tag;
    item.entry.bcid = expected.bcid;
    item.entry.l1id = expected.l1id;
    drive_q.push_back(item);
    drive_mode_q.push_back(ResetOutputMode);
    item = blank_item(BuildRecord);
    item.column = 6'd1;
    item.core_row = 6'd0;
    item.region = region_of(5, 10);
    item.tot[(5%2)*2+(10%2)] = 4'd3;
    drive_q.push_back(item);
    drive_mode_q.push_back(ResetOutputMode);
    drive_q.push_back(blank_item(BuildEnd));
    drive_mode_q.push_back(ResetOutputMode);
    expected_q.push_back(expected);
  endtask

  // The worked example again with fine_time on. The window starts at stamp
  // bits 2 and the record's stamp bits are 2, so its crossing is 0. The other
  // pixels of the region have no hit, and their codes must not show.
  task automatic add_fine_example();
    expected_item   expected;
    nd_build_item_t item;
    nd_out_mode_t   fine_mode;
    fine_mode = ResetOutputMode;
    fine_mode.fine_time = 1'b1;
    expected = new();
    expected.is_event = 1'b1;
    expected.mode = fine_mode;
    expected.ext_tag = 7'b0010011;
    expected.self_trigger = 1'b0;
    expected.bcid = 12'h123;
    expected.l1id = 8'd7;
    expected.hits.push_back(hit_key(5, 10, 4'd3, 2'd0, 4'd5, 1'b1));
    expected.records = 1;
    item = blank_item(BuildHeader);
    item.entry.ext_tag = expected.ext_tag;
    item.entry.bcid = expected.bcid;
    item.entry.l1id = expected.l1id;
    item.entry.window_start = 2'd2;
    drive_q.push_back(item);
    drive_mode_q.push_back(fine_mode);
    item = blank_item(BuildRecord);
    item.column = 6'd1;
    item.core_row = 6'd0;
    item.region = region_of(5, 10);
    item.tot[(5%2)*2+(10%2)] = 4'd3;
    item.stamp_low = 2'd2;
    item.fine = {4'd7, 4'd11, 4'd0, 4'd9};
    item.fine[(5%2)*2+(10%2)] = 4'd5;
    drive_q.push_back(item);
    drive_mode_q.push_back(fine_mode);
    drive_q.push_back(blank_item(BuildEnd));
    drive_mode_q.push_back(fine_mode);
    expected_q.push_back(expected);
  endtask

  // The worked example with source_field on
  task automatic add_source_example();
    expected_item   expected;
    nd_build_item_t item;
    nd_out_mode_t   source_mode;
    source_mode = ResetOutputMode;
    source_mode.source_field = 1'b1;
    expected = new();
    expected.is_event = 1'b1;
    expected.mode = source_mode;
    expected.ext_tag = 7'b0010011;
    expected.self_trigger = 1'b0;
    expected.bcid = 12'h123;
    expected.l1id = 8'd7;
    expected.hits.push_back(hit_key(5, 10, 4'd3, 2'd0, 4'd0, 1'b0));
    expected.records = 1;
    item = blank_item(BuildHeader);
    item.entry.ext_tag = expected.ext_tag;
    item.entry.bcid = expected.bcid;
    item.entry.l1id = expected.l1id;
    drive_q.push_back(item);
    drive_mode_q.push_back(source_mode);
    item = blank_item(BuildRecord);
    item.column = 6'd1;
    item.core_row = 6'd0;
    item.region = region_of(5, 10);
    item.tot[(5%2)*2+(10%2)] = 4'd3;
    drive_q.push_back(item);
    drive_mode_q.push_back(source_mode);
    drive_q.push_back(blank_item(BuildEnd));
    drive_mode_q.push_back(source_mode);
    expected_q.push_back(expected);
  endtask

  // Input driver: holds an item until taken, modes are junk except at headers
  logic input_taken;
  bit stall_record_count;
  int unsigned record_stalls;
  int unsigned records_taken;

  always @(posedge clk) begin
    input_taken <= rst_n && encoder_valid && encoder_ready;
    if (rst_n && stall_record_count && encoder_valid && (encoder_item.kind == BuildRecord)) begin
      if (encoder_ready) begin
        records_taken++;
      end else begin
        record_stalls++;
      end
    end
  end

  always @(negedge clk) begin
    bit present;
    if (input_taken) begin
      void'(drive_q.pop_front());
      void'(drive_mode_q.pop_front());
    end
    if (encoder_valid && !input_taken) begin
      present = 1'b1;
    end else begin
      present = rst_n && (drive_q.size() > 0) && ($urandom_range(99) >= input_gap_percent);
    end
    if (present) begin
      encoder_valid <= 1'b1;
      encoder_item <= drive_q[0];
      mode <= (drive_q[0].kind == BuildHeader) ? drive_mode_q[0] : nd_out_mode_t'($urandom);
    end else begin
      encoder_valid <= 1'b0;
      encoder_item <= nd_build_item_t'({$urandom, $urandom, $urandom, $urandom});
      mode <= nd_out_mode_t'($urandom);
    end
  end

  // Output side
  int unsigned packer_streams;
  nd_payload_t payload_q[$];
  nd_payload_t first_payloads[$];
  bit saw_full;

  always @(negedge clk) begin
    out_ready <= !hold_output && ($urandom_range(99) < ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      payload_q.push_back(out_payload);
      if (first_payloads.size() < 6) begin
        first_payloads.push_back(out_payload);
      end
    end
    if (rst_n && buffer_full) begin
      saw_full <= 1'b1;
    end
    // An idle packer holds no bits, so it emits nothing in the next cycle
    packer_idle_q <= rst_n && packer_idle;
    if (rst_n && packer_idle_q) begin
      check(!packer_valid, "packer emits a payload in the cycle after it was idle");
    end
    if (rst_n && packer_valid && packer_ready && packer_payload.stream_start) begin
      packer_streams++;
    end
  end

  // Decoder
  bit bit_q[$];
  nd_out_mode_t stream_mode;
  int unsigned stream_lanes;
  int unsigned stream_payloads;
  logic [StreamNumberWidth-1:0] next_stream_number;
  bit stream_open;
  int unsigned strict_first;
  int unsigned strict_end;
  int unsigned strict_streams;
  nd_out_mode_t previous_stream_mode = ResetOutputMode;
  int unsigned streams_seen;
  int unsigned items_decoded;
  int unsigned tree_records;
  longint unsigned tree_bits_total;
  int unsigned records_decoded;
  longint unsigned address_bits_total;
  int unsigned extended_headers;
  int unsigned source_streams;
  int unsigned source_lane_payloads;
  int unsigned fine_records;
  int unsigned fine_values;

  task automatic next_payload(output nd_payload_t payload);
    while (payload_q.size() == 0) begin
      @(posedge clk);
    end
    payload = payload_q.pop_front();
  endtask

  // The payload layout comes with each payload, as a receiver knows it from
  // the lane's idle and service frames. With the source field the two bits
  // after the new-stream bit are the source, 0 for the chip's own payloads.
  task automatic open_stream();
    nd_payload_t payload;
    logic [8:0] header;
    int top;
    int next_bit;
    next_payload(payload);
    check(payload.data[63] == 1'b1, "first payload of a stream without the new-stream bit");
    check(payload.stream_start == 1'b1, "stream_start low on the first payload of a stream");
    top = 62;
    if (payload.source_field) begin
      check(payload.data[62:61] == 2'b00, "own payload with a non-zero source");
      top = 60;
    end
    check(payload.data[top-:4] == next_stream_number, $sformatf(
          "stream number %0d, expected %0d", payload.data[top-:4], next_stream_number));
    header = payload.data[top-4-:9];
    next_bit = top - 13;
    stream_mode.raw_map = header[6];
    stream_mode.tot_off = header[5];
    stream_mode.prefix_table = header[4:2];
    stream_mode.bcid_enable = header[1];
    stream_mode.l1id_enable = header[0];
    stream_mode.source_field = payload.source_field;
    if (header[8:7] == 2'd3) begin
      // Extended header: lane code and fine_time follow the nine bits, and
      // the source field bit after them where the layout has it
      stream_mode.lanes = nd_lane_code_e'(payload.data[next_bit-:2]);
      stream_mode.fine_time = payload.data[next_bit-2];
      check(payload.data[next_bit-:2] != 2'd3, "extended stream header with lane code 3");
      next_bit -= 3;
      if (payload.source_field) begin
        check(payload.data[next_bit] == 1'b1, "extension without the source field bit");
        next_bit -= 1;
        source_streams++;
      end else begin
        check(stream_mode.fine_time == 1'b1, "extended stream header without fine_time");
      end
      extended_headers++;
    end else begin
      check(!payload.source_field, "stream header in the source field layout is not extended");
      stream_mode.lanes = nd_lane_code_e'(header[8:7]);
      stream_mode.fine_time = 1'b0;
    end
    check(payload.lanes == stream_mode.lanes, "payload lanes differ from the stream header");
    stream_lanes = (stream_mode.lanes == Lanes4) ? 4 : (stream_mode.lanes == Lanes2) ? 2 : 1;
    for (int bit_index = next_bit; bit_index >= 0; bit_index--) begin
      bit_q.push_back(payload.data[bit_index]);
    end
    stream_payloads = 1;
    next_stream_number = next_stream_number + 1'b1;
    stream_open = 1'b1;
    streams_seen++;
  endtask

  task automatic continue_stream();
    nd_payload_t payload;
    int top;
    next_payload(payload);
    check(payload.stream_start == 1'b0, "stream_start inside a stream");
    check(payload.lanes == stream_mode.lanes, "payload lanes differ from the stream header");
    check(payload.source_field == stream_mode.source_field,
          "payload layout changes inside a stream");
    top = 62;
    if (stream_mode.source_field) begin
      check(payload.data[62:61] == 2'b00, "own payload with a non-zero source");
      top = 60;
    end
    if (stream_payloads < stream_lanes) begin
      check(payload.data[63] == 1'b1, "first payload on a lane without the new-stream bit");
      check(payload.data[top-:4] == next_stream_number - 1'b1,
            "stream number differs on a later lane");
      if (stream_mode.source_field) source_lane_payloads++;
      for (int bit_index = top - 4; bit_index >= 0; bit_index--) begin
        bit_q.push_back(payload.data[bit_index]);
      end
    end else begin
      check(payload.data[63] == 1'b0, "new-stream bit inside a stream");
      for (int bit_index = top; bit_index >= 0; bit_index--) begin
        bit_q.push_back(payload.data[bit_index]);
      end
    end
    stream_payloads++;
  endtask

  task automatic get_bits(input int unsigned count, output logic [63:0] value);
    value = '0;
    for (int unsigned index = 0; index < count; index++) begin
      if (bit_q.size() == 0) begin
        continue_stream();
      end
      value = {value[62:0], 1'(bit_q.pop_front())};
    end
  endtask

  // Child pattern of a tree node from its codeword ([1] is the first child)
  task automatic get_pattern(input logic [2:0] table_select, output logic [1:0] pattern,
                             inout int unsigned bits_used);
    logic [63:0] value;
    logic [ 1:0] patterns[3];
    case (table_select)
      3'd1: patterns = '{2'b01, 2'b11, 2'b10};
      3'd2: patterns = '{2'b10, 2'b01, 2'b11};
      3'd3: patterns = '{2'b10, 2'b11, 2'b01};
      3'd4: patterns = '{2'b11, 2'b01, 2'b10};
      3'd5: patterns = '{2'b11, 2'b10, 2'b01};
      default: patterns = '{2'b01, 2'b10, 2'b11};
    endcase
    get_bits(1, value);
    bits_used++;
    if (value[0] == 1'b0) begin
      pattern = patterns[0];
    end else begin
      get_bits(1, value);
      bits_used++;
      pattern = value[0] ? patterns[2] : patterns[1];
    end
  endtask

  task automatic get_tree(input logic [2:0] table_select, output logic [15:0] map,
                          output int unsigned bits_used);
    logic [1:0] root;
    logic [1:0] half_pattern;
    logic [1:0] row_pattern;
    logic [1:0] pair_pattern;
    map = '0;
    bits_used = 0;
    get_pattern(table_select, root, bits_used);
    for (int half = 0; half < 2; half++) begin
      if (root[1-half]) begin
        get_pattern(table_select, half_pattern, bits_used);
        for (int row_in_half = 0; row_in_half < 2; row_in_half++) begin
          if (half_pattern[1-row_in_half]) begin
            get_pattern(table_select, row_pattern, bits_used);
            for (int pair = 0; pair < 2; pair++) begin
              if (row_pattern[1-pair]) begin
                get_pattern(table_select, pair_pattern, bits_used);
                for (int pixel = 0; pixel < 2; pixel++) begin
                  if (pair_pattern[1-pixel]) begin
                    map[4*(2*half+row_in_half)+2*pair+pixel] = 1'b1;
                  end
                end
              end
            end
          end
        end
      end
    end
  endtask

  task automatic decode_event(input expected_item expected);
    logic [63:0] value;
    logic [ExtTagWidth-1:0] ext_tag;
    logic [1:0] flags;
    logic [BcidWidth-1:0] bcid;
    logic [L1idWidth-1:0] l1id;
    hit_key_t hits[$];
    logic [CoreColWidth-1:0] timeouts[$];
    int current_column;
    int previous_row;
    bit row_known;
    bit done;
    int unsigned event_records;

    event_records = 0;
    get_bits(ExtTagWidth, value);
    ext_tag = value[ExtTagWidth-1:0];
    get_bits(2, value);
    flags = value[1:0];
    bcid  = '0;
    l1id  = '0;
    if (stream_mode.bcid_enable) begin
      get_bits(BcidWidth, value);
      bcid = value[BcidWidth-1:0];
    end
    if (stream_mode.l1id_enable) begin
      get_bits(L1idWidth, value);
      l1id = value[L1idWidth-1:0];
    end

    current_column = -1;
    previous_row = 0;
    row_known = 1'b0;
    done = 1'b0;
    while (!done) begin
      int column;
      int row;
      int unsigned address_bits;
      logic half;
      logic [15:0] map;
      logic [15:0][TotWidth-1:0] tots;
      logic [15:0][FineWidth-1:0] fines;
      logic [StampLowWidth-1:0] crossing;
      bit is_record;
      is_record = 1'b0;
      get_bits(1, value);
      address_bits = 1;
      if (value[0]) begin
        check(row_known, "row code without a record before it in the column");
        column = current_column;
        get_bits(1, value);
        address_bits++;
        if (!value[0]) begin
          row = previous_row;
        end else begin
          get_bits(1, value);
          address_bits++;
          if (!value[0]) begin
            row = previous_row + 1;
          end else begin
            get_bits(QuarterRowWidth, value);
            address_bits += QuarterRowWidth;
            row = int'(value[QuarterRowWidth-1:0]);
            check((row != previous_row) && (row != previous_row + 1),
                  "absolute row code where a short one fits");
          end
        end
        is_record = 1'b1;
      end else begin
        get_bits(2, value);
        address_bits += 2;
        case (value[1:0])
          2'b10: begin
            column = current_column + 1;
            get_bits(QuarterRowWidth, value);
            address_bits += QuarterRowWidth;
            row = int'(value[QuarterRowWidth-1:0]);
            is_record = 1'b1;
          end
          2'b11: begin
            get_bits(CoreColWidth, value);
            column = int'(value[CoreColWidth-1:0]);
            check(column != current_column + 1, "absolute column token for the next column");
            check(!(row_known && (column == current_column)),
                  "absolute column token where a 1 token fits");
            get_bits(QuarterRowWidth, value);
            address_bits += CoreColWidth + QuarterRowWidth;
            row = int'(value[QuarterRowWidth-1:0]);
            is_record = 1'b1;
          end
          2'b01: begin
            get_bits(CoreColWidth, value);
            timeouts.push_back(value[CoreColWidth-1:0]);
            current_column = int'(value[CoreColWidth-1:0]);
            row_known = 1'b0;
          end
          default: done = 1'b1;
        endcase
      end
      if (is_record) begin
        int unsigned tree_bits;
        get_bits(1, value);
        half = value[0];
        address_bits++;
        if (stream_mode.raw_map) begin
          get_bits(16, value);
          for (int pixel = 0; pixel < 16; pixel++) begin
            map[pixel] = value[15-pixel];
          end
        end else begin
          get_tree(stream_mode.prefix_table, map, tree_bits);
          tree_records++;
          tree_bits_total += longint'(tree_bits);
        end
        check(map != '0, "record with an empty map");
        check((column >= 0) && (column < 64) && (row >= 0) && (row < 128),
              "record address out of range");
        records_decoded++;
        event_records++;
        address_bits_total += longint'(address_bits);
        tots = '0;
        for (int pixel = 0; pixel < 16; pixel++) begin
          if (map[pixel] && !stream_mode.tot_off) begin
            get_bits(TotWidth, value);
            tots[pixel] = value[TotWidth-1:0];
            check(tots[pixel] != '0, "hit with ToT 0");
          end
        end
        crossing = '0;
        fines = '1;
        if (stream_mode.fine_time) begin
          get_bits(StampLowWidth, value);
          crossing = value[StampLowWidth-1:0];
          fine_records++;
          for (int pixel = 0; pixel < 16; pixel++) begin
            if (map[pixel]) begin
              get_bits(1, value);
              if (value[0]) begin
                get_bits(FineWidth, value);
                fines[pixel] = value[FineWidth-1:0];
                check(fines[pixel] < FineWidth'(12), $sformatf(
                      "fine value %0d follows its presence bit", fines[pixel]));
                fine_values++;
              end
            end
          end
        end
        for (int pixel = 0; pixel < 16; pixel++) begin
          if (map[pixel]) begin
            hits.push_back(hit_key(
                           row * 4 + pixel / 4,
                           column * 8 + half * 4 + pixel % 4,
                           tots[pixel],
                           crossing,
                           fines[pixel],
                           stream_mode.fine_time
                           ));
          end
        end
        current_column = column;
        previous_row = row;
        row_known = 1'b1;
      end
    end

    check(expected.is_event, "event decoded where a marker was sent");
    if (!expected.is_event) begin
      return;
    end
    check(stream_mode == expected.mode, $sformatf(
          "event in a stream with modes %h, sent with %h", stream_mode, expected.mode));
    check(ext_tag == expected.ext_tag, $sformatf(
          "extended tag %h, expected %h", ext_tag, expected.ext_tag));
    check(flags == {expected.self_trigger, 1'b0}, $sformatf(
          "flags %b, expected %b", flags, {expected.self_trigger, 1'b0}));
    if (expected.mode.bcid_enable) begin
      check(bcid == expected.bcid, $sformatf("BCID %h, expected %h", bcid, expected.bcid));
    end
    if (expected.mode.l1id_enable) begin
      check(l1id == expected.l1id, $sformatf("L1ID %h, expected %h", l1id, expected.l1id));
    end
    check(timeouts == expected.timeouts, "timeout columns differ");
    check(event_records == expected.records, $sformatf(
          "%0d records decoded, %0d expected (event %0d)",
          event_records,
          expected.records,
          items_decoded
          ));
    hits.sort();
    expected.hits.sort();
    check(hits.size() == expected.hits.size(), $sformatf(
          "%0d hits decoded, %0d sent (event %0d)", hits.size(), expected.hits.size(), items_decoded
          ));
    if (hits.size() == expected.hits.size()) begin
      for (int index = 0; index < hits.size(); index++) begin
        if (hits[index] != expected.hits[index]) begin
          fail($sformatf(
               "hit %0d: row %0d col %0d tot %0d crossing %0d fine %b, expected row %0d col %0d tot %0d crossing %0d fine %b",
               index,
               hits[index][28:20],
               hits[index][19:11],
               hits[index][10:7],
               hits[index][6:5],
               hits[index][4:0],
               expected.hits[index][28:20],
               expected.hits[index][19:11],
               expected.hits[index][10:7],
               expected.hits[index][6:5],
               expected.hits[index][4:0]
               ));
          break;
        end
      end
      checks++;
    end
  endtask

  task automatic decode_marker(input expected_item expected);
    logic [63:0] value;
    get_bits(L1idWidth, value);
    check(!expected.is_event, "marker decoded where an event was sent");
    check(value[L1idWidth-1:0] == expected.first_l1id, "marker first L1ID differs");
    get_bits(RejectCountWidth, value);
    check(value[RejectCountWidth-1:0] == expected.count, "marker count differs");
  endtask

  task automatic close_stream(input int unsigned events_in_stream);
    int unsigned limit;
    while (bit_q.size() > 0) begin
      check(bit_q.pop_front() == 1'b0, "bits after the end of stream are not zero");
    end
    while ((stream_payloads % stream_lanes) != 0) begin
      continue_stream();
      while (bit_q.size() > 0) begin
        check(bit_q.pop_front() == 1'b0, "padding payload is not zero");
      end
    end
    if (events_in_stream == 0) begin
      check(stream_mode == previous_stream_mode, $sformatf(
            "marker-only stream with modes %h, the stream before had %h",
            stream_mode,
            previous_stream_mode
            ));
    end
    previous_stream_mode = stream_mode;
    limit = (stream_events == 0) ? 1 : int'(stream_events);
    if ((streams_seen > strict_first) && (streams_seen <= strict_end)
        && (events_in_stream < limit)) begin
      strict_streams++;
      check(
          (expected_q.size() > 0) && expected_q[0].is_event && (expected_q[0].mode != stream_mode),
          $sformatf(
          "stream %0d closed after %0d of %0d events with payloads in the buffer",
          streams_seen - 1,
          events_in_stream,
          limit
          ));
    end
    check(events_in_stream <= limit, $sformatf(
          "%0d events in a stream, limit %0d", events_in_stream, limit));
    stream_open = 1'b0;
  endtask

  initial begin : decoder
    logic [63:0] value;
    int unsigned events_in_stream;
    next_stream_number = '0;
    @(posedge rst_n);
    forever begin
      open_stream();
      events_in_stream = 0;
      forever begin
        expected_item expected;
        get_bits(1, value);
        if (value[0]) begin
          check(expected_q.size() > 0, "event decoded after every sent item");
          if (expected_q.size() == 0) begin
            break;
          end
          expected = expected_q.pop_front();
          decode_event(expected);
          events_in_stream++;
          items_decoded++;
        end else begin
          get_bits(1, value);
          if (value[0]) begin
            check(expected_q.size() > 0, "marker decoded after every sent item");
            if (expected_q.size() == 0) begin
              break;
            end
            expected = expected_q.pop_front();
            decode_marker(expected);
            items_decoded++;
          end else begin
            close_stream(events_in_stream);
            break;
          end
        end
      end
    end
  end

  // Test sequence
  int unsigned items_sent;

  task automatic wait_drained(input int unsigned limit_cycles);
    int unsigned waited;
    waited = 0;
    while (((drive_q.size() != 0) || (items_decoded != items_sent) || stream_open)
           && (waited < limit_cycles)) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // STREAM_EVENTS changes only while no stream is open or in flight, so the
  // next stream is sure to sample the new value
  task automatic pick_stream_events();
    case ($urandom_range(
        5
    ))
      0: stream_events = 8'd0;
      1: stream_events = 8'd1;
      2: stream_events = 8'd2;
      3: stream_events = 8'd3;
      4: stream_events = 8'd255;
      default: stream_events = 8'(4 + $urandom_range(20));
    endcase
  endtask

  nd_out_mode_t traffic_mode;
  bit steady_mode;

  task automatic add_events(input int unsigned events);
    for (int unsigned index = 0; index < events; index++) begin
      if (!steady_mode && ($urandom_range(99) < 30)) begin
        traffic_mode = random_mode();
      end
      if ($urandom_range(99) < 15) begin
        add_marker();
        items_sent++;
      end
      add_event(traffic_mode);
      items_sent++;
    end
  endtask

  task automatic add_traffic(input int unsigned events);
    pick_stream_events();
    traffic_mode = random_mode();
    add_events(events);
  endtask

  int unsigned random_tree_records;
  longint unsigned random_tree_bits;
  int unsigned line_tree_records;
  longint unsigned line_tree_bits;

  initial begin : sequence_block
    rst_n = 1'b0;
    cycle = 0;
    encoder_valid = 1'b0;
    encoder_item = '0;
    mode = ResetOutputMode;
    out_ready = 1'b0;
    hold_output = 1'b0;
    input_gap_percent = 0;
    ready_percent = 100;
    stall_record_count = 1'b0;
    line_shapes = 1'b0;
    dense_quarters = 1'b0;
    stream_events = 8'd16;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Worked example alone on an idle output
    add_example();
    items_sent++;
    wait_drained(2000);
    check(first_payloads.size() == 2, "worked example did not give two payloads");
    if (first_payloads.size() >= 2) begin
      check(first_payloads[0].data == ExamplePayload0, $sformatf(
            "worked example payload 0 is %h, expected %h", first_payloads[0].data, ExamplePayload0
            ));
      check(first_payloads[1].data == ExamplePayload1, $sformatf(
            "worked example payload 1 is %h, expected %h", first_payloads[1].data, ExamplePayload1
            ));
      check(first_payloads[0].stream_start && !first_payloads[1].stream_start,
            "worked example stream_start flags");
    end

    // The same with fine_time on, a stream of its own
    add_fine_example();
    items_sent++;
    wait_drained(2000);
    check(first_payloads.size() == 4, "fine time example did not give two payloads");
    if (first_payloads.size() == 4) begin
      check(first_payloads[2].data == FineExamplePayload0, $sformatf(
            "fine time example payload 0 is %h, expected %h",
            first_payloads[2].data,
            FineExamplePayload0
            ));
      check(first_payloads[3].data == FineExamplePayload1, $sformatf(
            "fine time example payload 1 is %h, expected %h",
            first_payloads[3].data,
            FineExamplePayload1
            ));
      check(first_payloads[2].stream_start && !first_payloads[3].stream_start,
            "fine time example stream_start flags");
    end

    // The same with source_field on, a stream of its own
    add_source_example();
    items_sent++;
    wait_drained(2000);
    check(first_payloads.size() == 6, "source field example did not give two payloads");
    if (first_payloads.size() == 6) begin
      check(first_payloads[4].data == SourceExamplePayload0, $sformatf(
            "source field example payload 0 is %h, expected %h",
            first_payloads[4].data,
            SourceExamplePayload0
            ));
      check(first_payloads[5].data == SourceExamplePayload1, $sformatf(
            "source field example payload 1 is %h, expected %h",
            first_payloads[5].data,
            SourceExamplePayload1
            ));
      check(first_payloads[4].source_field && first_payloads[5].source_field,
            "source field example payloads without the layout");
    end

    // Random traffic with gaps and backpressure
    input_gap_percent = 30;
    ready_percent = 60;
    add_traffic(NumEvents / 4);
    wait_drained(100000);

    // Full speed in and out, record stalls counted
    input_gap_percent = 0;
    ready_percent = 100;
    stall_record_count = 1'b1;
    add_traffic(NumEvents / 4);
    wait_drained(100000);
    stall_record_count = 1'b0;

    // Output held until the payload buffer is full
    // While the buffer holds payloads, a stream may close only at its event
    // limit or before an event with other modes. The window starts once any
    // stream closed on an empty buffer has left the packer, and ends before the
    // stream open at the release.
    hold_output = 1'b1;
    add_traffic(NumEvents / 4);
    while (buffer_empty) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    strict_first = packer_streams;
    for (int unsigned waited = 0; (waited < StallPhaseCycles) && !saw_full; waited++) begin
      if (drive_q.size() < 100) begin
        add_events(10);
      end
      @(posedge clk);
    end
    check(saw_full, "payload buffer never filled while the output was held");
    strict_end = (packer_streams > 0) ? packer_streams - 1 : 0;
    hold_output = 1'b0;
    ready_percent = 30;
    wait_drained(200000);

    // Sparse events, each stream closed by the empty buffer
    input_gap_percent = 90;
    ready_percent = 100;
    add_traffic(NumEvents / 4);
    wait_drained(200000);

    // Column-long line clusters, for the tree ratio of that shape
    random_tree_records = tree_records;
    random_tree_bits = tree_bits_total;
    line_shapes = 1'b1;
    input_gap_percent = 0;
    add_traffic(NumEvents / 8);
    wait_drained(100000);
    line_shapes = 1'b0;
    line_tree_records = tree_records - random_tree_records;
    line_tree_bits = tree_bits_total - random_tree_bits;

    // Full quarter-cores in one crossing, so that a record and its fine
    // fields each need two fields
    dense_quarters = 1'b1;
    add_traffic(NumEvents / 8);
    wait_drained(100000);

    // The same with the fine time on, one set of modes and the output held
    // until the buffer is full. A record's second fine field does not open an
    // event, so every stream closed in the window must hold STREAM_EVENTS
    // events.
    steady_mode = 1'b1;
    stream_events = 8'(2 + $urandom_range(6));
    traffic_mode = random_mode();
    traffic_mode.fine_time = 1'b1;
    saw_full = 1'b0;
    hold_output = 1'b1;
    add_events(NumEvents / 16);
    while (buffer_empty) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    strict_first = packer_streams;
    for (int unsigned waited = 0; (waited < StallPhaseCycles) && !saw_full; waited++) begin
      if (drive_q.size() < 100) begin
        add_events(4);
      end
      @(posedge clk);
    end
    check(saw_full, "payload buffer never filled in the dense phase with the output held");
    strict_end = (packer_streams > 0) ? packer_streams - 1 : 0;
    hold_output = 1'b0;
    ready_percent = 30;
    wait_drained(200000);
    check(strict_end > strict_first, "no stream closed in the dense phase with the output held");
    ready_percent = 100;
    steady_mode = 1'b0;
    dense_quarters = 1'b0;

    // Reset again, then a marker alone: stream 0 with the reset modes
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    next_stream_number   = '0;
    previous_stream_mode = ResetOutputMode;
    @(negedge clk);
    rst_n = 1'b1;
    input_gap_percent = 0;
    add_marker();
    items_sent++;
    wait_drained(2000);
    add_traffic(4);
    wait_drained(20000);

    repeat (20) @(posedge clk);
    check(drive_q.size() == 0, "items left in the driver");
    check(items_decoded == items_sent, $sformatf(
          "%0d items decoded, %0d sent", items_decoded, items_sent));
    check(!stream_open, "last stream was not closed");
    check(expected_q.size() == 0, "expected items left over");
    check(buffer_empty, "payload buffer not empty at the end");
    check(packer_idle, "packer not idle at the end");

    $display("streams %0d, items %0d, records %0d, stream events %0d", streams_seen, items_decoded,
             records_decoded, stream_events);
    if (random_tree_records > 0) begin
      $display(
          "tree map bits per record, random clusters: %0.2f versus raw 16 (%0.1f %%) over %0d records",
          real'(random_tree_bits) / random_tree_records,
          100.0 * real'(random_tree_bits) / random_tree_records / 16.0, random_tree_records);
    end
    if (line_tree_records > 0) begin
      $display(
          "tree map bits per record, column-long lines: %0.2f versus raw 16 (%0.1f %%) over %0d records",
          real'(line_tree_bits) / line_tree_records,
          100.0 * real'(line_tree_bits) / line_tree_records / 16.0, line_tree_records);
    end
    if (records_decoded > 0) begin
      $display("address bits per record %0.2f (token, column, row, half)",
               real'(address_bits_total) / records_decoded);
    end
    $display("full-speed phase: %0d records taken, %0d cycles a record waited", records_taken,
             record_stalls);
    $display("%0d streams closed early with the buffer holding payloads, all before a mode change",
             strict_streams);
    $display("%0d extended stream headers, %0d records with fine fields, %0d fine values",
             extended_headers, fine_records, fine_values);
    $display("%0d streams in the source field layout, %0d of their first payloads on later lanes",
             source_streams, source_lane_payloads);
    check(source_streams > 0, "no stream in the source field layout");
    check(source_lane_payloads > 0, "no source field stream on more than one lane");
    check(extended_headers > 0, "no stream with the fine time");
    check(fine_values > 0, "no fine value decoded");
    $display("%0d checks, %0d errors", checks, errors);
    if ((errors == 0) && (checks > 0)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
