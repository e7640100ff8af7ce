// Naiad-ROC shared types, widths and constants

package nd_pkg;

  // Matrix geometry
  localparam int unsigned MatrixRows = 384;
  localparam int unsigned MatrixCols = 400;
  localparam int unsigned CoreSize = 8;
  localparam int unsigned RegionSize = 2;
  localparam int unsigned QuarterSize = 4;
  localparam int unsigned RegionPixels = RegionSize * RegionSize;
  localparam int unsigned CoreRegions = (CoreSize / RegionSize) * (CoreSize / RegionSize);
  localparam int unsigned CoreRowsMax = 64;
  localparam int unsigned CoreColsMax = 64;
  localparam int unsigned CoreRowWidth = 6;
  localparam int unsigned CoreColWidth = 6;
  localparam int unsigned RegionIndexWidth = 4;
  localparam int unsigned PixelRowWidth = 9;
  localparam int unsigned PairColWidth = 8;
  localparam int unsigned QuarterRowWidth = 7;
  localparam int unsigned PixelInCoreWidth = $clog2(CoreSize);
  localparam int unsigned RegionInCoreWidth = $clog2(CoreSize / RegionSize);
  localparam int unsigned PairInCoreWidth = $clog2(CoreSize / 2);
  localparam int unsigned RegionHitCountWidth = $clog2(RegionPixels + 1);
  localparam int unsigned CoreHitCountWidth = $clog2(CoreSize * CoreSize + 1);
  localparam int unsigned HitSumWidth = $clog2(MatrixRows * MatrixCols + 1);

  // Floorplan
  // A core is a 400 um square, so a single-cycle hop of at most 2 mm spans five
  // core columns along the periphery or five cores up a column. The event
  // builder, trigger unit and configuration sit at the middle of the periphery.
  localparam int unsigned HopColumns = 5;
  localparam int unsigned HopCores = 5;
  localparam int unsigned FloorColumns = 50;
  localparam int unsigned FloorCoreRows = 48;

  // Register depths of the links across the floorplan. Every link is padded to
  // the full-size depth, so reduced matrices keep the timing of the chip. The
  // reset release ends in a register of its own for every core and every
  // periphery unit, one more than the hops. The sums are registered at each
  // column foot and then added in pairs, one add a stage, so the periphery's
  // tree is one level per halving of a side and one for the root.
  localparam int unsigned PeripheryHops = (FloorColumns + 2 * HopColumns - 2) / (2 * HopColumns);
  localparam int unsigned ColumnGroupsMax = (FloorCoreRows + HopCores - 1) / HopCores;
  localparam int unsigned ColumnHops = ColumnGroupsMax - 1;
  localparam int unsigned ResetDepth = PeripheryHops + ColumnHops + 1;
  localparam int unsigned BcastDepth = 1 + PeripheryHops + ColumnHops;
  localparam int unsigned SumColumnStages = ColumnGroupsMax;
  localparam int unsigned SumSideLevels = $clog2((FloorColumns + 1) / 2);
  localparam int unsigned SumPeripheryStages = SumSideLevels + 2;

  // Time
  localparam int unsigned CyclesPerCrossing = 12;
  localparam int unsigned CrossingsPerSymbol = 4;
  localparam int unsigned CyclesPerSymbol = CyclesPerCrossing * CrossingsPerSymbol;
  localparam int unsigned PhaseWidth = 4;
  localparam int unsigned StampWidth = 10;
  localparam int unsigned BcidWidth = 12;
  localparam int unsigned L1idWidth = 8;

  // Trigger
  localparam int unsigned LatencyMin = 16;
  localparam int unsigned LatencyMax = 1000;
  localparam int unsigned LatencyWidth = 10;
  localparam int unsigned WindowMax = 4;
  localparam int unsigned WindowWidth = 2;
  localparam int unsigned DecideDelay = 7;
  localparam int unsigned SettleCrossings = 1024;
  localparam int unsigned NumTags = 32;
  localparam int unsigned TagWidth = 5;
  localparam int unsigned TagCountWidth = 3;
  // Trigger sequence number: the tag with two lap bits, so that two sequence
  // numbers up to 32 apart either way can be ordered
  localparam int unsigned TagSeqWidth = TagWidth + 2;
  // Closed count of a resync, two's complement from -32 to 32
  localparam int unsigned ClosedCountWidth = TagWidth + 2;
  localparam int unsigned SymbolTagWidth = 5;
  localparam int unsigned ExtTagWidth = SymbolTagWidth + 2;
  localparam int unsigned RejectCountWidth = 16;
  localparam int unsigned FlagWidth = 2;

  // Region buffer
  localparam int unsigned RegionSlots = 8;
  localparam int unsigned SlotIndexWidth = 3;
  localparam int unsigned TotWidth = 4;
  localparam int unsigned TotMax = 15;
  localparam int unsigned TrimWidth = 4;
  localparam int unsigned PixelConfigWidth = 8;
  localparam int unsigned InjectWidthWidth = 4;
  localparam int unsigned InjectMaskWidth = 8;
  localparam int unsigned CalDelayWidth = 9;
  localparam int unsigned FinePhaseWidth = 4;
  localparam int unsigned CalControlWidth = InjectWidthWidth + 1 + FinePhaseWidth;

  // Fine time of arrival
  // A fine value is the window cycle, 0 to 11, of a selected pixel's last rise
  // before the crossing sample. Codes 12 to 15 mean none, and FineNone is the
  // one the matrix writes. StampLowWidth bits of the slot's stamp go with its
  // record, so that the periphery can place it inside a trigger's window.
  localparam int unsigned FineWidth = 4;
  localparam int unsigned FineCycles = CyclesPerCrossing;
  localparam logic [FineWidth-1:0] FineNone = 4'hF;
  localparam int unsigned FinePhaseMax = FineCycles - 1;
  localparam int unsigned StampLowWidth = WindowWidth;

  // Output
  localparam int unsigned PayloadWidth = 64;
  localparam int unsigned FrameWidth = 66;
  localparam int unsigned NumLanes = 4;
  localparam int unsigned StreamNumberWidth = 4;
  localparam int unsigned FieldLengthWidth = 7;
  localparam int unsigned PayloadBufferDepth = 1024;
  localparam int unsigned ScramblerWidth = 58;
  localparam int unsigned SyncWidth = 2;
  localparam int unsigned BlockTypeWidth = 8;
  localparam int unsigned LaneCodeWidth = 2;
  localparam int unsigned LaneSelectWidth = $clog2(NumLanes);
  localparam int unsigned ActiveLaneCountWidth = $clog2(NumLanes + 1);
  localparam int unsigned PrefixTableWidth = 3;
  localparam int unsigned ChildPatternWidth = 2;
  localparam int unsigned StreamEventsWidth = 8;
  localparam logic [SyncWidth-1:0] SyncData = 2'b01;
  localparam logic [SyncWidth-1:0] SyncControl = 2'b10;
  localparam logic [BlockTypeWidth-1:0] BlockIdle = 8'h1E;
  localparam logic [BlockTypeWidth-1:0] BlockReadback = 8'h4B;
  localparam logic [BlockTypeWidth-1:0] BlockMonitor = 8'h2D;
  localparam logic [BlockTypeWidth-1:0] BlockCut = 8'h55;

  // Merging of neighbor chips' streams
  // Input k is forwarded with source k+1, and source 0 is the chip's own data.
  localparam int unsigned NumInputs = 3;
  localparam int unsigned InputIndexWidth = $clog2(NumInputs);
  localparam int unsigned SourceWidth = 2;
  localparam int unsigned ForwardDepth = 16;
  localparam int unsigned DataPaceWidth = 4;

  // Payload bits with the source field on
  localparam int unsigned NewStreamBit = PayloadWidth - 1;
  localparam int unsigned SourceLowBit = PayloadWidth - 1 - SourceWidth;
  localparam int unsigned SourcedStreamBits = PayloadWidth - 1 - SourceWidth;

  // Control frame fields of the merging feature, as payload bit positions
  // before scrambling. Each layout bit is the active source_field and sits in
  // bits that are zero with the field off, so those frames are unchanged.
  localparam int unsigned IdleLayoutBit = 0;
  localparam int unsigned ReadbackLayoutBit = 18;
  localparam int unsigned ReadbackOriginLowBit = 16;
  localparam int unsigned MonitorIndexLowBit = 51;
  localparam int unsigned MonitorIndexTopBit = 50;
  localparam int unsigned MonitorLayoutBit = 32;
  localparam int unsigned CutSourceLowBit = 0;

  // Stream header extension with the source field on: lane code, fine_time
  // and source_field
  localparam int unsigned HeaderExtensionWidth = LaneCodeWidth + 1;
  localparam int unsigned HeaderExtensionWidthMerge = LaneCodeWidth + 2;

  // Enable and output lane of each input, as in MERGE_CONTROL
  typedef struct packed {
    logic [LaneSelectWidth-1:0] lane;
    logic enable;
  } nd_merge_input_t;

  typedef struct packed {nd_merge_input_t [NumInputs-1:0] inputs;} nd_merge_control_t;

  localparam int unsigned MergeControlWidth = $bits(nd_merge_control_t);

  // Registers
  localparam int unsigned RegAddrWidth = 7;
  localparam int unsigned RegAddrLowWidth = 2;
  localparam int unsigned RegDataWidth = 16;
  localparam int unsigned ChipIdWidth = 3;
  localparam int unsigned ReadbackAddrWidth = 20;
  localparam int unsigned NumMonitorCounters = 21;
  localparam int unsigned MonitorWidth = 32;
  localparam int unsigned ServiceRatioWidth = 8;
  localparam int unsigned BuildTimeoutWidth = 16;
  localparam int unsigned ResyncBoundWidth = 16;
  localparam int unsigned CoreSelectWidth = CoreColWidth + CoreRowWidth;
  localparam int unsigned MonitorSelectWidth = $clog2(NumMonitorCounters);
  // Counters 21 to 32 belong to the inputs. They need a sixth index bit, so
  // they have an enum of their own beside the chip's 21.
  localparam int unsigned NumMonitorCountersMerge = NumMonitorCounters + 4 * NumInputs;
  localparam int unsigned MonitorSelectWidthMerge = $clog2(NumMonitorCountersMerge);
  localparam int unsigned MonitorStepWidth = 3;
  localparam int unsigned ReadbackSourceWidth = 4;

  // Command symbols
  localparam int unsigned SymbolWidth = 16;
  localparam int unsigned SymbolDataWidth = 9;
  localparam int unsigned SymbolCheckWidth = 4;
  localparam int unsigned SymbolCodeWidth = 3;

  typedef enum logic [SymbolCodeWidth-1:0] {
    SymData    = 3'd0,
    SymTrigger = 3'd1,
    SymBcr     = 3'd2,
    SymEcr     = 3'd3,
    SymSync    = 3'd4,
    SymWrite   = 3'd5,
    SymRead    = 3'd6,
    SymCal     = 3'd7
  } nd_symbol_code_e;

  typedef struct packed {
    nd_symbol_code_e code;
    logic [SymbolDataWidth-1:0] data;
    logic [SymbolCheckWidth-1:0] check;
  } nd_symbol_t;

  // Check field: CRC-4, x^4 + x + 1, zero initial value, over bits 15:4, bit 15 first
  function automatic logic [SymbolCheckWidth-1:0] nd_symbol_crc(
      input logic [SymbolWidth-SymbolCheckWidth-1:0] bits);
    logic [SymbolCheckWidth-1:0] crc;
    logic feedback;
    crc = '0;
    for (int i = SymbolWidth - SymbolCheckWidth - 1; i >= 0; i--) begin
      feedback = crc[3] ^ bits[i];
      crc = {crc[2:0], 1'b0} ^ (feedback ? 4'b0011 : 4'b0000);
    end
    return crc;
  endfunction

  // Pixel configuration byte
  typedef struct packed {
    logic fine_enable;
    logic hitor_enable;
    logic inject_enable;
    logic mask;
    logic [TrimWidth-1:0] trim;
  } nd_pixel_config_t;

  // Output modes, sampled per event at the encoder input
  typedef enum logic [LaneCodeWidth-1:0] {
    Lanes1 = 2'd0,
    Lanes2 = 2'd1,
    Lanes4 = 2'd2
  } nd_lane_code_e;

  typedef struct packed {
    logic source_field;
    logic fine_time;
    nd_lane_code_e lanes;
    logic l1id_enable;
    logic bcid_enable;
    logic [PrefixTableWidth-1:0] prefix_table;
    logic tot_off;
    logic raw_map;
  } nd_out_mode_t;

  localparam int unsigned OutputModeWidth = $bits(nd_out_mode_t);

  // Broadcast word, one per crossing, down every column
  typedef enum logic [2:0] {
    BcastNone      = 3'd0,
    BcastPixWrite  = 3'd1,
    BcastPixRead   = 3'd2,
    BcastCountRead = 3'd3,
    BcastInject    = 3'd4,
    BcastResync    = 3'd5
  } nd_bcast_op_e;

  // Operation fields by op:
  //   PixWrite  column (core column), row (pixel row), pair (pair in core, 0..3), all_rows, data
  //   PixRead   column, row, pair, data ignored
  //   CountRead column, row[5:0] (core row), data[1:0] as nd_count_select_e
  //   Inject    data {column mask, row mask}, digital, width, row[3:0] fine phase
  //   Resync    column, data as nd_resync_data_t
  typedef struct packed {
    nd_bcast_op_e op;
    logic [CoreColWidth-1:0] column;
    logic [PixelRowWidth-1:0] row;
    logic [PairInCoreWidth-1:0] pair;
    logic all_rows;
    logic digital;
    logic [InjectWidthWidth-1:0] width;
    logic [RegDataWidth-1:0] data;
  } nd_bcast_op_t;

  // Core counter of a count read
  typedef enum logic [1:0] {
    CountStored  = 2'd0,
    CountLost    = 2'd1,
    CountDropped = 2'd2
  } nd_count_select_e;

  localparam int unsigned CountSelectWidth = $bits(nd_count_select_e);

  // Resync data: the restart tag and the number of tags from it that have
  // closed, this word's close included. The count is negative when the
  // restart tag lies ahead of the closes.
  typedef struct packed {
    logic [RegDataWidth-ClosedCountWidth-TagWidth-1:0] reserved;
    logic [ClosedCountWidth-1:0] closed;
    logic [TagWidth-1:0] restart_tag;
  } nd_resync_data_t;

  typedef struct packed {
    logic [StampWidth-1:0] stamp;
    logic decide_valid;
    logic [StampWidth-1:0] decide_stamp;
    logic [TagWidth-1:0] first_tag;
    logic [TagCountWidth-1:0] tag_count;
    logic close_valid;
    logic [TagWidth-1:0] close_tag;
    logic flush;
    nd_bcast_op_t op;
  } nd_bcast_t;

  // Region slot as seen by the core controller
  typedef enum logic [1:0] {
    SlotFree    = 2'd0,
    SlotWaiting = 2'd1,
    SlotMatched = 2'd2
  } nd_slot_state_e;

  typedef struct packed {
    nd_slot_state_e state;
    logic [TagWidth-1:0] first_tag;
    logic [TagCountWidth-1:0] count;
    logic [RegionPixels-1:0][TotWidth-1:0] tot;
    logic [StampLowWidth-1:0] stamp_low;
    logic [RegionPixels-1:0][FineWidth-1:0] fine;
  } nd_slot_view_t;

  // Column chain item
  typedef enum logic [1:0] {
    ItemRecord   = 2'd0,
    ItemDone     = 2'd1,
    ItemReadback = 2'd2,
    ItemFlush    = 2'd3
  } nd_item_kind_e;

  typedef enum logic [1:0] {
    ReadbackPixel = 2'd0,
    ReadbackStored = 2'd1,
    ReadbackLost = 2'd2,
    ReadbackDropped = 2'd3
  } nd_readback_kind_e;

  // Field use by kind:
  //   Record    tag, core_row, region, tot (pixel p of the region at tot[p], 0 for no hit),
  //             stamp_low, fine (pixel p at fine[p], FineNone for no value)
  //   Done      tag
  //   Readback  core_row, tag[1:0] readback kind, tag[2] pixel row in region,
  //             region (pixel reads), tot as 16 data bits
  //   Flush     no field, on the column link only
  typedef struct packed {
    nd_item_kind_e kind;
    logic [TagWidth-1:0] tag;
    logic [CoreRowWidth-1:0] core_row;
    logic [RegionIndexWidth-1:0] region;
    logic [RegionPixels-1:0][TotWidth-1:0] tot;
    logic [StampLowWidth-1:0] stamp_low;
    logic [RegionPixels-1:0][FineWidth-1:0] fine;
  } nd_chain_item_t;

  // Readbacks a core holds while its chain stage is busy
  localparam int unsigned ReadbackStoreDepth = 4;

  // Items held in a column
  localparam int unsigned CoreQueueDepth = 16;
  localparam int unsigned ChainStageDepth = 2;
  localparam int unsigned EocDepth = 32;

  // Column links
  // Each column's buffer beside the event builder holds EocDepth items, and
  // the column foot holds as many credits.
  localparam int unsigned EocCountWidth = $clog2(EocDepth + 1);

  // Hits dropped by a resync
  // A core drops its matched slots and the records in its queue and chain
  // stage, and takes one more record from the core above in the same cycle.
  // The end-of-column buffer drops the entries it holds when the flush marker
  // arrives.
  localparam int unsigned RegionDropMax = RegionSlots * RegionPixels;
  localparam int unsigned CoreHeldHitsMax = (CoreQueueDepth + ChainStageDepth + 1) * RegionPixels;
  localparam int unsigned CoreDropMax = CoreRegions * RegionDropMax + CoreHeldHitsMax;
  localparam int unsigned EocDropMax = EocDepth * RegionPixels;
  localparam int unsigned RegionDropCountWidth = $clog2(RegionDropMax + 1);
  localparam int unsigned CoreHeldHitsWidth = $clog2(CoreHeldHitsMax + 1);
  localparam int unsigned CoreDropCountWidth = $clog2(CoreDropMax + 1);
  // A core gives its dropped hits as partial counts of four regions each,
  // which the column adds, because an output sum of more regions missed the
  // output budget
  localparam int unsigned CoreDropParts = 4;
  localparam int unsigned EocDropCountWidth = $clog2(EocDropMax + 1);
  localparam int unsigned HitDropSumWidth = $clog2(
      (MatrixRows / CoreSize) * (MatrixCols / CoreSize) * CoreDropMax + 1
  );
  localparam int unsigned ColumnSumWidth = $clog2(FloorCoreRows * CoreSize * CoreSize + 1);
  localparam int unsigned ColumnDropSumWidth = $clog2(FloorCoreRows * CoreDropMax + 1);

  // Readback items dropped by a resync
  // A core drops its store and the readbacks in its chain stage, with one more
  // taken from the core above, and a read that finds the store full is counted
  // with them. The end-of-column buffer drops the readbacks it holds.
  localparam int unsigned CoreReadDropMax = ReadbackStoreDepth + ChainStageDepth + 1;
  localparam int unsigned CoreReadDropWidth = $clog2(CoreReadDropMax + 1);
  localparam int unsigned ColumnReadDropWidth = $clog2(FloorCoreRows * CoreReadDropMax + 1);

  // Pixel hits of a region record: its non-zero ToT values
  function automatic logic [RegionHitCountWidth-1:0] nd_record_hits(
      input logic [RegionPixels-1:0][TotWidth-1:0] tot);
    logic [RegionHitCountWidth-1:0] hits;
    hits = '0;
    for (int pixel = 0; pixel < RegionPixels; pixel++) begin
      hits = hits + RegionHitCountWidth'(tot[pixel] != '0);
    end
    return hits;
  endfunction

  // Trigger table entry
  typedef struct packed {
    logic [ExtTagWidth-1:0] ext_tag;
    logic [BcidWidth-1:0] bcid;
    logic [L1idWidth-1:0] l1id;
    logic self_trigger;
    logic [RejectCountWidth-1:0] reject_count;
    // L1ID of the first rejection counted here
    logic [L1idWidth-1:0] reject_l1id;
    // Low stamp bits of the first crossing of the trigger's window
    logic [StampLowWidth-1:0] window_start;
  } nd_trig_entry_t;

  // Pending rejection marker
  typedef struct packed {
    logic [L1idWidth-1:0] first_l1id;
    logic [RejectCountWidth-1:0] count;
  } nd_marker_t;

  // Event builder to encoder
  typedef enum logic [2:0] {
    BuildHeader  = 3'd0,
    BuildRecord  = 3'd1,
    BuildTimeout = 3'd2,
    BuildEnd     = 3'd3,
    BuildMarker  = 3'd4
  } nd_build_kind_e;

  // Field use by kind:
  //   Header   entry (ext_tag, bcid, l1id, self_trigger)
  //   Record   column, record (core_row, region, tot, stamp_low, fine)
  //   Timeout  column
  //   End      nothing
  //   Marker   marker
  typedef struct packed {
    nd_build_kind_e kind;
    nd_trig_entry_t entry;
    logic [CoreColWidth-1:0] column;
    logic [CoreRowWidth-1:0] core_row;
    logic [RegionIndexWidth-1:0] region;
    logic [RegionPixels-1:0][TotWidth-1:0] tot;
    logic [StampLowWidth-1:0] stamp_low;
    logic [RegionPixels-1:0][FineWidth-1:0] fine;
    nd_marker_t marker;
  } nd_build_item_t;

  // Encoder to packer: a variable-length field, first bit at bits[63]
  typedef struct packed {
    logic first;
    logic last;
    logic is_event;
    nd_out_mode_t mode;
    logic [FieldLengthWidth-1:0] length;
    logic [PayloadWidth-1:0] bits;
  } nd_field_t;

  // Packer to payload buffer and lane framer. The lane count and source field
  // travel with every payload, so the framer applies them at stream starts.
  typedef struct packed {
    logic stream_start;
    logic source_field;
    nd_lane_code_e lanes;
    logic [PayloadWidth-1:0] data;
  } nd_payload_t;

  // Readback entry queued for service frames
  typedef enum logic [ReadbackSourceWidth-1:0] {
    SourceRegister = 4'd0,
    SourcePixel    = 4'd1,
    SourceStored   = 4'd2,
    SourceLost     = 4'd3,
    SourceDropped  = 4'd4
  } nd_readback_source_e;

  typedef struct packed {
    nd_readback_source_e source;
    logic [ReadbackAddrWidth-1:0] address;
    logic [RegDataWidth-1:0] data;
  } nd_readback_t;

  // Readback entry with its origin (0 own, k+1 from input k)
  typedef struct packed {
    logic [SourceWidth-1:0] origin;
    nd_readback_t entry;
  } nd_origin_readback_t;

  // Monitor counter indices
  typedef enum logic [MonitorSelectWidth-1:0] {
    MonHitsOut          = 5'd0,
    MonTriggersReceived = 5'd1,
    MonTriggersAccepted = 5'd2,
    MonRejectedFull     = 5'd3,
    MonRejectedSettling = 5'd4,
    MonHitsLost         = 5'd5,
    MonColumnTimeouts   = 5'd6,
    MonColumnResyncs    = 5'd7,
    MonBuilderStalls    = 5'd8,
    MonLaneStalls       = 5'd9,
    MonBadCheck         = 5'd10,
    MonBrokenCommand    = 5'd11,
    MonUnexpectedData   = 5'd12,
    MonLockLoss         = 5'd13,
    MonTmrCorrections   = 5'd14,
    MonSelfTriggers     = 5'd15,
    MonIgnoredTriggers  = 5'd16,
    MonLateDiscards     = 5'd17,
    MonHitsStored       = 5'd18,
    MonReadbackDropped  = 5'd19,
    MonHitsDropped      = 5'd20
  } nd_monitor_index_e;

  // Monitor counter indices of the inputs, input k at the first of each kind plus k
  typedef enum logic [MonitorSelectWidthMerge-1:0] {
    MonForwarded0       = 6'd21,
    MonForwarded1       = 6'd22,
    MonForwarded2       = 6'd23,
    MonForwardDiscards0 = 6'd24,
    MonForwardDiscards1 = 6'd25,
    MonForwardDiscards2 = 6'd26,
    MonInputErrors0     = 6'd27,
    MonInputErrors1     = 6'd28,
    MonInputErrors2     = 6'd29,
    MonInputLockLoss0   = 6'd30,
    MonInputLockLoss1   = 6'd31,
    MonInputLockLoss2   = 6'd32
  } nd_input_monitor_e;

  // Hops from the middle of the periphery to the foot of core column COLUMN of
  // NUM_COLUMNS, counted in whole hops of HopColumns
  function automatic int unsigned nd_column_hops(input int unsigned column,
                                                 input int unsigned num_columns);
    int unsigned distance;
    distance = (2 * column + 1 > num_columns) ? 2 * column + 1 - num_columns :
        num_columns - 2 * column - 1;
    return (distance + 2 * HopColumns - 1) / (2 * HopColumns);
  endfunction

  // Lane count decode
  function automatic logic [ActiveLaneCountWidth-1:0] nd_lane_count(input nd_lane_code_e code);
    case (code)
      Lanes2:  return 3'd2;
      Lanes4:  return 3'd4;
      default: return 3'd1;
    endcase
  endfunction

endpackage
