// Hit-map encoder: turns the event builder's items into the variable-length
// fields of the output stream. Stage 0 merges consecutive region records of one
// quarter-core into a 4x4 map and turns headers, markers, timeouts and ends
// into tokens. Stage 1 writes the address code against the column and row of
// the previous record, stages 1 and 2 build the map and the ToT string, and
// stage 3 (nd_encoder_output) joins address, map, ToT and a trailing token
// into one or two fields. The output queue takes two fields a cycle, so a map
// that needs two fields (it always came from two or more records) costs no
// input cycle. In an event with the fine time, a record only merges with
// records of its own crossing, and stages 1 and 2 build its fine fields beside
// the tree code.

`include "nd_assert.svh"

module nd_hitmap_encoder
  import nd_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           in_valid_i,
    output logic           in_ready_o,
    input  nd_build_item_t in_item_i,
    input  nd_out_mode_t   mode_i,
    output logic           out_valid_o,
    input  logic           out_ready_i,
    output nd_field_t      out_field_o
);

  localparam int unsigned QuarterPixels = QuarterSize * QuarterSize;
  localparam int unsigned QuarterRegions = 4;
  localparam int unsigned TokenWidth = 32;
  localparam int unsigned TokenLengthWidth = 6;
  localparam int unsigned HeadWidth = 64;
  localparam int unsigned HeadLengthWidth = 6;
  localparam int unsigned AddressWidth = 32;
  localparam int unsigned AddressLengthWidth = 5;
  localparam int unsigned TreeMaxBits = 32;
  localparam int unsigned TreeLengthWidth = 6;
  localparam int unsigned FineMaxBits = StampLowWidth + QuarterPixels * (1 + FineWidth);
  localparam int unsigned FineLengthWidth = $clog2(FineMaxBits + 1);
  localparam logic [CoreColWidth:0] ColumnBeforeFirst = '1;

  typedef logic [QuarterPixels-1:0][TotWidth-1:0] quarter_tot_t;
  typedef logic [QuarterPixels-1:0][FineWidth-1:0] quarter_fine_t;

  // Quarter-core map with an optional trailing token
  typedef struct packed {
    logic has_map;
    logic [CoreColWidth-1:0] column;
    logic [QuarterRowWidth-1:0] row;
    logic half;
    logic [QuarterPixels-1:0] map;
    quarter_tot_t tot;
    quarter_fine_t fine;
    logic [StampLowWidth-1:0] crossing;
    logic has_token;
    nd_build_kind_e token_kind;
    logic [CoreColWidth-1:0] token_column;
    logic [TokenWidth-1:0] token_bits;
    logic [TokenLengthWidth-1:0] token_length;
    nd_out_mode_t mode;
  } stage_item_t;

  // Stage 0: quarter-core assembly
  logic stage1_valid_q;
  logic stage1_ready;
  stage_item_t stage1_item_q, stage1_item_d;
  logic stage1_load;

  logic accumulator_valid_q, accumulator_valid_d;
  logic [CoreColWidth-1:0] accumulator_column_q, accumulator_column_d;
  logic [QuarterRowWidth-1:0] accumulator_row_q, accumulator_row_d;
  logic accumulator_half_q, accumulator_half_d;
  logic [QuarterPixels-1:0] accumulator_map_q, accumulator_map_d;
  quarter_tot_t accumulator_tot_q, accumulator_tot_d;
  quarter_fine_t accumulator_fine_q, accumulator_fine_d;
  logic [StampLowWidth-1:0] accumulator_crossing_q, accumulator_crossing_d;
  logic [QuarterRegions-1:0] accumulator_regions_q, accumulator_regions_d;
  nd_out_mode_t event_mode_q, event_mode_d;
  logic [StampLowWidth-1:0] event_window_start_q, event_window_start_d;

  logic [QuarterRowWidth-1:0] record_row;
  logic record_half;
  logic [$clog2(QuarterRegions)-1:0] record_region;
  logic [QuarterPixels-1:0] record_map;
  quarter_tot_t record_tot;
  quarter_fine_t record_fine;
  logic [StampLowWidth-1:0] record_crossing;
  logic crossing_matches;
  logic record_merges;
  logic is_record;
  logic is_token;
  logic opens_item;
  logic hold_input;
  logic take_input;
  logic [TokenWidth-1:0] token_bits;
  logic [TokenLengthWidth-1:0] token_length;
  nd_out_mode_t token_mode;

  // Region row 2 and 3 fall in the lower quarter-core, region column 2 and 3
  // in the right half. Pixel p of a region is 2*row_in_region + col_in_region.
  assign record_row = {in_item_i.core_row, in_item_i.region[3]};
  assign record_half = in_item_i.region[1];
  assign record_region = {in_item_i.region[2], in_item_i.region[0]};

  always_comb begin
    record_map  = '0;
    record_tot  = '0;
    record_fine = '0;
    for (int unsigned pixel = 0; pixel < RegionPixels; pixel++) begin
      automatic logic [$clog2(RegionPixels)-1:0] pixel_bits = $clog2(RegionPixels)'(pixel);
      automatic
      logic [$clog2(
QuarterPixels
)-1:0]
      map_index = {
        in_item_i.region[2], pixel_bits[1], in_item_i.region[0], pixel_bits[0]
      };
      record_map[map_index]  = (in_item_i.tot[pixel] != '0);
      record_tot[map_index]  = in_item_i.tot[pixel];
      record_fine[map_index] = in_item_i.fine[pixel];
    end
  end

  // Crossing of the record inside its trigger's window. Stamps wrap at a
  // multiple of four, so two low bits of each are enough.
  assign record_crossing = in_item_i.stamp_low - event_window_start_q;
  assign crossing_matches = !event_mode_q.fine_time || (accumulator_crossing_q == record_crossing);

  assign is_record = (in_item_i.kind == BuildRecord);
  assign is_token = !is_record;
  assign opens_item = (in_item_i.kind == BuildHeader) || (in_item_i.kind == BuildMarker);
  assign record_merges = accumulator_valid_q
      && (accumulator_column_q == in_item_i.column)
      && (accumulator_row_q == record_row)
      && (accumulator_half_q == record_half)
      && !accumulator_regions_q[record_region]
      && crossing_matches;

  // A header or marker never meets an open map in a well-formed sequence. If
  // one does, the map leaves first and the item waits a cycle.
  assign hold_input = accumulator_valid_q && opens_item;
  assign in_ready_o = stage1_ready && !(in_valid_i && hold_input);
  assign take_input = in_valid_i && in_ready_o;

  // Token bits
  always_comb begin
    token_bits   = '0;
    token_length = '0;
    token_mode   = event_mode_q;
    case (in_item_i.kind)
      BuildHeader: begin
        token_mode = mode_i;
        case ({
          mode_i.bcid_enable, mode_i.l1id_enable
        })
          2'b11: begin
            token_bits[TokenWidth-1-:30] = {
              1'b1,
              in_item_i.entry.ext_tag,
              in_item_i.entry.self_trigger,
              1'b0,
              in_item_i.entry.bcid,
              in_item_i.entry.l1id
            };
            token_length = TokenLengthWidth'(30);
          end
          2'b10: begin
            token_bits[TokenWidth-1-:22] = {
              1'b1,
              in_item_i.entry.ext_tag,
              in_item_i.entry.self_trigger,
              1'b0,
              in_item_i.entry.bcid
            };
            token_length = TokenLengthWidth'(22);
          end
          2'b01: begin
            token_bits[TokenWidth-1-:18] = {
              1'b1,
              in_item_i.entry.ext_tag,
              in_item_i.entry.self_trigger,
              1'b0,
              in_item_i.entry.l1id
            };
            token_length = TokenLengthWidth'(18);
          end
          default: begin
            token_bits[TokenWidth-1-:10] = {
              1'b1, in_item_i.entry.ext_tag, in_item_i.entry.self_trigger, 1'b0
            };
            token_length = TokenLengthWidth'(10);
          end
        endcase
      end
      BuildMarker: begin
        token_bits[TokenWidth-1-:26] = {2'b01, in_item_i.marker.first_l1id, in_item_i.marker.count};
        token_length = TokenLengthWidth'(26);
      end
      BuildTimeout: begin
        token_bits[TokenWidth-1-:9] = {3'b001, in_item_i.column};
        token_length = TokenLengthWidth'(9);
      end
      default: begin
        token_bits[TokenWidth-1-:3] = 3'b000;
        token_length = TokenLengthWidth'(3);
      end
    endcase
  end

  // Merge, flush and token hand-off
  always_comb begin
    accumulator_valid_d = accumulator_valid_q;
    accumulator_column_d = accumulator_column_q;
    accumulator_row_d = accumulator_row_q;
    accumulator_half_d = accumulator_half_q;
    accumulator_map_d = accumulator_map_q;
    accumulator_tot_d = accumulator_tot_q;
    accumulator_fine_d = accumulator_fine_q;
    accumulator_crossing_d = accumulator_crossing_q;
    accumulator_regions_d = accumulator_regions_q;
    event_mode_d = event_mode_q;
    event_window_start_d = event_window_start_q;

    stage1_load = 1'b0;
    stage1_item_d = '0;
    stage1_item_d.has_map = accumulator_valid_q;
    stage1_item_d.column = accumulator_column_q;
    stage1_item_d.row = accumulator_row_q;
    stage1_item_d.half = accumulator_half_q;
    stage1_item_d.map = accumulator_map_q;
    stage1_item_d.tot = accumulator_tot_q;
    stage1_item_d.fine = accumulator_fine_q;
    stage1_item_d.crossing = accumulator_crossing_q;
    stage1_item_d.token_kind = in_item_i.kind;
    stage1_item_d.token_column = in_item_i.column;
    stage1_item_d.token_bits = token_bits;
    stage1_item_d.token_length = token_length;
    stage1_item_d.mode = event_mode_q;

    if (in_valid_i && stage1_ready && hold_input) begin
      stage1_load = 1'b1;
      accumulator_valid_d = 1'b0;
    end else if (take_input && is_record) begin
      if (record_merges) begin
        accumulator_map_d = accumulator_map_q | record_map;
        accumulator_tot_d = accumulator_tot_q | record_tot;
        accumulator_fine_d = accumulator_fine_q | record_fine;
        accumulator_regions_d[record_region] = 1'b1;
      end else begin
        stage1_load = accumulator_valid_q;
        accumulator_valid_d = 1'b1;
        accumulator_column_d = in_item_i.column;
        accumulator_row_d = record_row;
        accumulator_half_d = record_half;
        accumulator_map_d = record_map;
        accumulator_tot_d = record_tot;
        accumulator_fine_d = record_fine;
        accumulator_crossing_d = record_crossing;
        accumulator_regions_d = '0;
        accumulator_regions_d[record_region] = 1'b1;
      end
    end else if (take_input && is_token) begin
      stage1_load = 1'b1;
      stage1_item_d.has_token = 1'b1;
      stage1_item_d.mode = token_mode;
      accumulator_valid_d = 1'b0;
      if (in_item_i.kind == BuildHeader) begin
        event_mode_d = mode_i;
        event_window_start_d = in_item_i.entry.window_start;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accumulator_valid_q <= 1'b0;
      event_mode_q <= '0;
      event_window_start_q <= '0;
    end else begin
      accumulator_valid_q <= accumulator_valid_d;
      event_mode_q <= event_mode_d;
      event_window_start_q <= event_window_start_d;
    end
  end

  always_ff @(posedge clk_i) begin
    accumulator_column_q <= accumulator_column_d;
    accumulator_row_q <= accumulator_row_d;
    accumulator_half_q <= accumulator_half_d;
    accumulator_map_q <= accumulator_map_d;
    accumulator_tot_q <= accumulator_tot_d;
    accumulator_fine_q <= accumulator_fine_d;
    accumulator_crossing_q <= accumulator_crossing_d;
    accumulator_regions_q <= accumulator_regions_d;
  end

  // Pipeline valid bits
  logic stage2_valid_q;
  logic stage2_ready, stage3_ready;
  logic stage2_load;

  assign stage2_ready = !stage2_valid_q || stage3_ready;
  assign stage1_ready = !stage1_valid_q || stage2_ready;
  assign stage2_load  = stage1_valid_q && stage2_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
    end else begin
      if (stage1_ready) begin
        stage1_valid_q <= stage1_load;
      end
      if (stage2_ready) begin
        stage2_valid_q <= stage1_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage1_load) begin
      stage1_item_q <= stage1_item_d;
    end
  end

  // Stage 1: address code against the previous record
  logic [CoreColWidth:0] current_column_q, current_column_d;
  logic [QuarterRowWidth-1:0] previous_row_q, previous_row_d;
  logic row_known_q, row_known_d;
  logic [AddressWidth-1:0] address_bits;
  logic [AddressLengthWidth-1:0] address_length;
  logic [CoreColWidth:0] map_column;
  logic [QuarterRowWidth:0] next_row;
  logic [QuarterPixels-1:0][TotWidth-1:0] tot_slot_d;

  assign map_column = {1'b0, stage1_item_q.column};
  assign next_row   = {1'b0, previous_row_q} + 1'b1;

  always_comb begin
    address_bits   = '0;
    address_length = '0;
    if (row_known_q && (map_column == current_column_q)) begin
      if (stage1_item_q.row == previous_row_q) begin
        address_bits[AddressWidth-1-:3] = {2'b10, stage1_item_q.half};
        address_length = AddressLengthWidth'(3);
      end else if ({1'b0, stage1_item_q.row} == next_row) begin
        address_bits[AddressWidth-1-:4] = {3'b110, stage1_item_q.half};
        address_length = AddressLengthWidth'(4);
      end else begin
        address_bits[AddressWidth-1-:11] = {3'b111, stage1_item_q.row, stage1_item_q.half};
        address_length = AddressLengthWidth'(11);
      end
    end else if (map_column == current_column_q + 1'b1) begin
      address_bits[AddressWidth-1-:11] = {3'b010, stage1_item_q.row, stage1_item_q.half};
      address_length = AddressLengthWidth'(11);
    end else begin
      address_bits[AddressWidth-1-:17] = {
        3'b011, stage1_item_q.column, stage1_item_q.row, stage1_item_q.half
      };
      address_length = AddressLengthWidth'(17);
    end
  end

  always_comb begin
    current_column_d = current_column_q;
    previous_row_d = previous_row_q;
    row_known_d = row_known_q;
    if (stage2_load) begin
      if (stage1_item_q.has_map) begin
        current_column_d = map_column;
        previous_row_d = stage1_item_q.row;
        row_known_d = 1'b1;
      end
      if (stage1_item_q.has_token && (stage1_item_q.token_kind == BuildHeader)) begin
        current_column_d = ColumnBeforeFirst;
        row_known_d = 1'b0;
      end
      if (stage1_item_q.has_token && (stage1_item_q.token_kind == BuildTimeout)) begin
        current_column_d = {1'b0, stage1_item_q.token_column};
        row_known_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_column_q <= ColumnBeforeFirst;
      previous_row_q <= '0;
      row_known_q <= 1'b0;
    end else begin
      current_column_q <= current_column_d;
      previous_row_q <= previous_row_d;
      row_known_q <= row_known_d;
    end
  end

  // ToT slot of every hit pixel: the number of hits before it in raw order
  always_comb begin
    for (int pixel = 0; pixel < QuarterPixels; pixel++) begin
      automatic logic [TotWidth:0] count = '0;
      for (int earlier = 0; earlier < pixel; earlier++) begin
        count = count + stage1_item_q.map[earlier];
      end
      tot_slot_d[pixel] = count[TotWidth-1:0];
    end
  end

  // Tree code, first half in this stage
  logic [TreeMaxBits-1:0] tree_bits;
  logic [TreeLengthWidth-1:0] tree_length;

  nd_encoder_tree u_tree (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_i        (stage2_load),
      .map_i         (stage1_item_q.map),
      .prefix_table_i(stage1_item_q.mode.prefix_table),
      .tree_o        (tree_bits),
      .tree_length_o (tree_length)
  );

  // Fine fields, first half in this stage
  logic [FineMaxBits-1:0] fine_bits;
  logic [FineLengthWidth-1:0] fine_length;

  nd_encoder_fine u_fine (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (stage2_load),
      .map_i        (stage1_item_q.map),
      .fine_i       (stage1_item_q.fine),
      .crossing_i   (stage1_item_q.crossing),
      .fine_o       (fine_bits),
      .fine_length_o(fine_length)
  );

  // Stage 2 registers. The address fields are spent in stage 1.
  /* verilator lint_off UNUSEDSIGNAL */
  stage_item_t stage2_item_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [AddressWidth-1:0] stage2_address_q;
  logic [AddressLengthWidth-1:0] stage2_address_length_q;
  logic [QuarterPixels-1:0][TotWidth-1:0] stage2_tot_slot_q;

  always_ff @(posedge clk_i) begin
    if (stage2_load) begin
      stage2_item_q <= stage1_item_q;
      stage2_address_q <= address_bits;
      stage2_address_length_q <= address_length;
      stage2_tot_slot_q <= tot_slot_d;
    end
  end

  // Stage 2: map, ToT string and the head (address, half, map)
  logic [QuarterPixels-1:0] raw_map;
  logic [PayloadWidth-1:0] map_bits;
  logic [TreeLengthWidth-1:0] map_length;
  logic [HeadWidth-1:0] head_bits;
  logic [HeadLengthWidth-1:0] head_length;
  logic [PayloadWidth-1:0] tot_bits;
  logic [FieldLengthWidth-1:0] tot_length;
  logic [TotWidth:0] hit_count;

  always_comb begin
    for (int pixel = 0; pixel < QuarterPixels; pixel++) begin
      raw_map[QuarterPixels-1-pixel] = stage2_item_q.map[pixel];
    end

    map_bits = '0;
    if (stage2_item_q.mode.raw_map) begin
      map_bits[PayloadWidth-1-:QuarterPixels] = raw_map;
      map_length = TreeLengthWidth'(QuarterPixels);
    end else begin
      map_bits[PayloadWidth-1-:TreeMaxBits] = tree_bits;
      map_length = tree_length;
    end

    head_bits   = '0;
    head_length = '0;
    if (stage2_item_q.has_map) begin
      head_bits[HeadWidth-1-:AddressWidth] = stage2_address_q;
      head_bits = head_bits | (map_bits >> stage2_address_length_q);
      head_length = HeadLengthWidth'(stage2_address_length_q) + map_length;
    end
  end

  always_comb begin
    tot_bits  = '0;
    hit_count = '0;
    for (int slot = 0; slot < QuarterPixels; slot++) begin
      for (int pixel = 0; pixel < QuarterPixels; pixel++) begin
        if (stage2_item_q.map[pixel] && (stage2_tot_slot_q[pixel] == TotWidth'(slot))) begin
          tot_bits[PayloadWidth-1-TotWidth*slot-:TotWidth] =
              tot_bits[PayloadWidth-1-TotWidth*slot-:TotWidth] | stage2_item_q.tot[pixel];
        end
      end
    end
    for (int pixel = 0; pixel < QuarterPixels; pixel++) begin
      hit_count = hit_count + stage2_item_q.map[pixel];
    end
    tot_length = {hit_count, 2'b00};
    if (!stage2_item_q.has_map || stage2_item_q.mode.tot_off) begin
      tot_bits   = '0;
      tot_length = '0;
    end
  end

  // Stage 3: join and cut into fields, then the output queue
  logic stage2_has_fine;

  assign stage2_has_fine = stage2_item_q.has_map && stage2_item_q.mode.fine_time;

  nd_encoder_output u_output (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (stage2_valid_q),
      .in_ready_o    (stage3_ready),
      .head_i        (head_bits),
      .head_length_i (head_length),
      .tot_i         (tot_bits),
      .tot_length_i  (tot_length),
      .fine_i        (fine_bits),
      .fine_length_i (fine_length),
      .has_fine_i    (stage2_has_fine),
      .has_token_i   (stage2_item_q.has_token),
      .token_kind_i  (stage2_item_q.token_kind),
      .token_i       (stage2_item_q.token_bits),
      .token_length_i(stage2_item_q.token_length),
      .mode_i        (stage2_item_q.mode),
      .out_valid_o   (out_valid_o),
      .out_ready_i   (out_ready_i),
      .out_field_o   (out_field_o)
  );

  // Assertions
  // Fine fields: the crossing, a presence bit a hit and four bits a value
  function automatic logic [FineLengthWidth-1:0] fine_length_of(input logic [QuarterPixels-1:0] map,
                                                                input quarter_fine_t fine);
    logic [FineLengthWidth-1:0] length;
    length = FineLengthWidth'(StampLowWidth);
    for (int pixel = 0; pixel < QuarterPixels; pixel++) begin
      if (map[pixel]) begin
        length = length + ((fine[pixel] < FineWidth'(FineCycles)) ?
            FineLengthWidth'(1 + FineWidth) : FineLengthWidth'(1));
      end
    end
    return length;
  endfunction

  `ND_ASSERT(fine_length_a, stage2_valid_q && stage2_has_fine |-> (fine_length == fine_length_of(
                            stage2_item_q.map, stage2_item_q.fine)), clk_i, rst_ni)
  `ND_ASSERT(
      merge_keeps_crossing_a,
      take_input && is_record && record_merges && event_mode_q.fine_time |-> (record_crossing == accumulator_crossing_q),
      clk_i, rst_ni)
  `ND_ASSERT_KNOWN(control_known_a, {in_valid_i, out_ready_i}, clk_i, rst_ni)
  `ND_ASSERT(item_known_a, in_valid_i |-> !$isunknown(in_item_i.kind), clk_i, rst_ni)
  `ND_ASSERT(item_kind_valid_a, in_valid_i |-> (in_item_i.kind <= BuildMarker), clk_i, rst_ni)
  `ND_ASSERT(record_has_hit_a, (in_valid_i && is_record) |-> (in_item_i.tot != '0), clk_i, rst_ni)
  `ND_ASSERT(opener_without_map_a, (in_valid_i && opens_item) |-> !accumulator_valid_q, clk_i,
             rst_ni)
  `ND_ASSERT_HANDSHAKE(in_handshake_a, in_valid_i, in_ready_o, in_item_i, clk_i, rst_ni)
  `ND_ASSERT_HANDSHAKE(out_handshake_a, out_valid_o, out_ready_i, out_field_o, clk_i, rst_ni)
  `ND_COVER(merge_c, take_input && is_record && record_merges, clk_i, rst_ni)
  `ND_COVER(
      repeat_region_c,
      take_input && is_record && accumulator_valid_q && (accumulator_column_q == in_item_i.column) && (accumulator_row_q == record_row) && (accumulator_half_q == record_half) && accumulator_regions_q[record_region],
      clk_i, rst_ni)
  `ND_COVER(
      crossing_split_c,
      take_input && is_record && accumulator_valid_q && event_mode_q.fine_time && (accumulator_column_q == in_item_i.column) && (accumulator_row_q == record_row) && (accumulator_half_q == record_half) && !accumulator_regions_q[record_region] && !crossing_matches,
      clk_i, rst_ni)

endmodule
