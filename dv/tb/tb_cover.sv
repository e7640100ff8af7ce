// Chip testbench cover points, bound into tb_top

module tb_cover
  import nd_pkg::*;
(
    input logic clk_i
);

  // Event headers at the encoder input, with the modes the event takes
  logic header_taken;
  nd_out_mode_t header_mode;

  assign header_taken = tb_top.u_dut.u_periphery.u_hitmap_encoder.in_valid_i
      && tb_top.u_dut.u_periphery.u_hitmap_encoder.in_ready_o
      && (tb_top.u_dut.u_periphery.u_hitmap_encoder.in_item_i.kind == BuildHeader);
  assign header_mode = tb_top.u_dut.u_periphery.u_hitmap_encoder.mode_i;

  covergroup output_mode_cg;
    lanes_cp: coverpoint header_mode.lanes {
      bins one = {Lanes1}; bins two = {Lanes2}; bins four = {Lanes4, 2'd3};
    }
    map_cp: coverpoint header_mode.raw_map {bins tree = {1'b0}; bins raw = {1'b1};}
    tot_cp: coverpoint header_mode.tot_off {bins tot_on = {1'b0}; bins tot_off = {1'b1};}
    lanes_map_tot_x: cross lanes_cp, map_cp, tot_cp;
  endgroup

  // Tree maps, by prefix table and the pattern of the root node
  localparam int unsigned MapBits = 16;
  localparam int unsigned HalfBits = MapBits / 2;

  logic tree_load;
  logic [2:0] tree_table;
  logic [1:0] root_pattern;
  logic [MapBits-1:0] tree_map;

  assign tree_load = tb_top.u_dut.u_periphery.u_hitmap_encoder.u_tree.load_i
      && !tb_top.u_dut.u_periphery.u_hitmap_encoder.stage1_item_q.mode.raw_map;
  assign tree_table = tb_top.u_dut.u_periphery.u_hitmap_encoder.u_tree.prefix_table_i;
  assign tree_map = tb_top.u_dut.u_periphery.u_hitmap_encoder.u_tree.map_i;
  assign root_pattern = {|tree_map[HalfBits-1:0], |tree_map[MapBits-1:HalfBits]};

  covergroup prefix_table_cg;
    table_cp: coverpoint tree_table {bins table_value[] = {[0 : 7]};}
    root_cp: coverpoint root_pattern {
      bins first_half = {2'b10}; bins second_half = {2'b01}; bins both_halves = {2'b11};
    }
    table_root_x: cross table_cp, root_cp;
  endgroup

  // Accepted triggers, by the latency and window in force
  logic trigger_accepted;
  logic [LatencyWidth-1:0] latency;
  logic [WindowWidth-1:0] window_code;

  assign trigger_accepted = tb_top.u_dut.u_periphery.u_trigger_unit.accept;
  assign latency = tb_top.u_dut.u_periphery.u_trigger_unit.u_broadcast.latency_q;
  assign window_code = tb_top.u_dut.u_periphery.u_trigger_unit.u_broadcast.window_code_q;

  covergroup latency_window_cg;
    latency_cp: coverpoint latency {
      bins minimum = {16}; bins between = {[17 : 999]}; bins maximum = {1000};
    }
    window_cp: coverpoint window_code {bins width[] = {[0 : 3]};}
    latency_window_x: cross latency_cp, window_cp;
  endgroup

  // Offered triggers, by outcome
  logic trigger_offered;
  logic [1:0] trigger_outcome;

  assign trigger_offered = tb_top.u_dut.u_periphery.u_trigger_unit.cand_valid;
  assign trigger_outcome = {
    tb_top.u_dut.u_periphery.u_trigger_unit.rejected_settling,
    tb_top.u_dut.u_periphery.u_trigger_unit.rejected_full
  };

  covergroup trigger_outcome_cg;
    outcome_cp: coverpoint trigger_outcome {
      bins accepted = {2'b00}; bins rejected_full = {2'b01}; bins rejected_settling = {2'b10};
    }
  endgroup

  // BCR and ECR against the trigger table occupancy
  logic counter_reset;
  logic [1:0] reset_kind;
  logic [5:0] occupancy;

  assign reset_kind = {tb_top.u_dut.u_periphery.ecr, tb_top.u_dut.u_periphery.bcr};
  assign counter_reset = reset_kind != '0;
  assign occupancy = tb_top.u_dut.u_periphery.occupancy;

  covergroup counter_reset_cg;
    kind_cp: coverpoint reset_kind {bins bcr = {2'b01}; bins ecr = {2'b10};}
    occupancy_cp: coverpoint occupancy {
      bins empty = {0}; bins partial = {[1 : NumTags - 1]}; bins full = {NumTags};
    }
    kind_occupancy_x: cross kind_cp, occupancy_cp;
  endgroup

  // Builder timeouts against column resyncs
  logic builder_timeout;
  logic resync_applied;
  logic resync_pending;
  logic timeout_pending;
  logic [1:0] builder_event;
  logic other_pending;

  assign builder_timeout = tb_top.u_dut.u_periphery.u_event_builder.send_timeout;
  assign resync_applied  = tb_top.u_dut.u_periphery.u_event_builder.u_resync.apply_o;
  assign resync_pending  = tb_top.u_dut.u_periphery.u_event_builder.u_resync.blocked_o != '0;
  assign timeout_pending = tb_top.u_dut.u_periphery.u_event_builder.skipping != '0;
  assign builder_event   = {resync_applied, builder_timeout};
  assign other_pending   = builder_timeout ? resync_pending : timeout_pending;

  covergroup builder_cg;
    event_cp: coverpoint builder_event {bins timeout = {2'b01}; bins resync = {2'b10};}
    pending_cp: coverpoint other_pending {bins alone = {1'b0}; bins with_other = {1'b1};}
    event_pending_x: cross event_cp, pending_cp;
  endgroup

  // Command symbols and their errors
  logic trigger_symbol;
  logic [CrossingsPerSymbol-1:0] trigger_pattern;
  logic command_error;
  logic [3:0] error_kind;

  assign trigger_symbol = tb_top.u_dut.u_periphery.trig_valid;
  assign trigger_pattern = tb_top.u_dut.u_periphery.trig_pattern;
  assign error_kind = {
    tb_top.u_dut.u_periphery.err_lock_loss,
    tb_top.u_dut.u_periphery.err_unexpected,
    tb_top.u_dut.u_periphery.err_broken,
    tb_top.u_dut.u_periphery.err_bad_check
  };
  assign command_error = error_kind != '0;

  covergroup trigger_pattern_cg;
    pattern_cp: coverpoint trigger_pattern {bins pattern[] = {[0 : 15]};}
  endgroup

  covergroup command_error_cg;
    bad_check_cp: coverpoint error_kind[0] {bins seen = {1'b1};}
    broken_cp: coverpoint error_kind[1] {bins seen = {1'b1};}
    unexpected_cp: coverpoint error_kind[2] {bins seen = {1'b1};}
    lock_loss_cp: coverpoint error_kind[3] {bins seen = {1'b1};}
  endgroup

  // Service frames, by the source of the readback entry they carry
  logic readback_sent;
  nd_readback_source_e readback_source;

  assign readback_sent   = tb_top.u_dut.u_periphery.service_pop;
  assign readback_source = tb_top.u_dut.u_periphery.service_entry.source;

  covergroup readback_cg;
    source_cp: coverpoint readback_source {
      bins register = {SourceRegister};
      bins pixel = {SourcePixel};
      bins stored = {SourceStored};
      bins lost = {SourceLost};
    }
  endgroup

  // Injections
  logic injection;
  logic injection_digital;

  assign injection = tb_top.u_dut.u_periphery.inject_req;
  assign injection_digital = tb_top.u_dut.u_periphery.inject_op.digital;

  covergroup injection_cg;
    kind_cp: coverpoint injection_digital {bins analog_pulse = {1'b0}; bins digital_force = {1'b1};}
  endgroup

  // Fine time data, from the items that enter the encoder. An event's records
  // follow the modes and the window start of its header, so both are kept from
  // the header on. The offset is the record's crossing inside the trigger's
  // window, worked out here from the record's stamp bits.
  nd_build_item_t build_item;
  logic record_taken;
  logic event_fine_time;
  logic [StampLowWidth-1:0] event_window_start;
  logic [StampLowWidth-1:0] record_offset;
  logic [FineWidth-1:0] pixel_fine;
  logic record_repeated;
  logic [CoreColWidth+CoreRowWidth+RegionIndexWidth-1:0] record_address;
  logic [CoreColWidth+CoreRowWidth+RegionIndexWidth-1:0] last_address;
  logic last_address_valid;

  assign build_item = tb_top.u_dut.u_periphery.u_hitmap_encoder.in_item_i;
  assign record_taken = tb_top.u_dut.u_periphery.u_hitmap_encoder.in_valid_i
      && tb_top.u_dut.u_periphery.u_hitmap_encoder.in_ready_o && (build_item.kind == BuildRecord);
  assign record_offset = build_item.stamp_low - event_window_start;
  assign record_address = {build_item.column, build_item.core_row, build_item.region};
  assign record_repeated = last_address_valid && (record_address == last_address);

  covergroup fine_mode_cg;
    lanes_cp: coverpoint header_mode.lanes {
      bins one = {Lanes1}; bins two = {Lanes2}; bins four = {Lanes4, 2'd3};
    }
    map_cp: coverpoint header_mode.raw_map {bins tree = {1'b0}; bins raw = {1'b1};}
    tot_cp: coverpoint header_mode.tot_off {bins tot_on = {1'b0}; bins tot_off = {1'b1};}
    fine_lanes_map_tot_x: cross lanes_cp, map_cp, tot_cp;
  endgroup

  covergroup fine_value_cg;
    value_cp: coverpoint pixel_fine {
      bins cycle[] = {[0 : FinePhaseMax]}; bins none = {[FineCycles : 15]};
    }
  endgroup

  covergroup fine_record_cg;
    offset_cp: coverpoint record_offset {bins offset[] = {[0 : 3]};}
    repeated_cp: coverpoint record_repeated {bins repeated = {1'b1};}
  endgroup

  output_mode_cg output_mode = new();
  prefix_table_cg prefix_table = new();
  latency_window_cg latency_window = new();
  trigger_outcome_cg trigger_outcomes = new();
  counter_reset_cg counter_resets = new();
  builder_cg builder = new();
  trigger_pattern_cg trigger_patterns = new();
  command_error_cg command_errors = new();
  readback_cg readbacks = new();
  injection_cg injections = new();
  fine_mode_cg fine_modes = new();
  fine_value_cg fine_values = new();
  fine_record_cg fine_records = new();

  // Sampling
  // Every group is sampled at its own event only, so a bin counts events and
  // never idle cycles. Nothing is sampled before the first reset, because the
  // chip starts from a random state and its first cycles would hit bins.
  always @(posedge clk_i) begin
    if (tb_top.started) begin
      if (header_taken) output_mode.sample();
      if (tree_load && (tree_map != '0)) prefix_table.sample();
      if (trigger_accepted) latency_window.sample();
      if (trigger_offered) trigger_outcomes.sample();
      if (counter_reset) counter_resets.sample();
      if (builder_timeout || resync_applied) builder.sample();
      if (trigger_symbol) trigger_patterns.sample();
      if (command_error) command_errors.sample();
      if (readback_sent) readbacks.sample();
      if (injection) injections.sample();
      if (header_taken) begin
        event_fine_time = header_mode.fine_time;
        event_window_start = build_item.entry.window_start;
        last_address_valid = 1'b0;
        if (header_mode.fine_time) fine_modes.sample();
      end
      if (record_taken && event_fine_time) begin
        fine_records.sample();
        for (int pixel = 0; pixel < RegionPixels; pixel++) begin
          if (build_item.tot[pixel] != '0) begin
            pixel_fine = build_item.fine[pixel];
            fine_values.sample();
          end
        end
      end
      if (record_taken) begin
        last_address = record_address;
        last_address_valid = 1'b1;
      end
    end
  end

  // Bins hit in this run
  // Coverage queries return 0 under Verilator and take no bin counts there,
  // so its runs are judged from their coverage data instead.
`ifndef VERILATOR
  function automatic void report_bins(string name, int covered, int total);
    $display("cover %s: %0d of %0d bins", name, covered, total);
  endfunction

  final begin
    int covered;
    int total;
    void'(output_mode.lanes_map_tot_x.get_inst_coverage(covered, total));
    report_bins("output_mode.lanes_map_tot_x", covered, total);
    void'(prefix_table.table_root_x.get_inst_coverage(covered, total));
    report_bins("prefix_table.table_root_x", covered, total);
    void'(latency_window.latency_window_x.get_inst_coverage(covered, total));
    report_bins("latency_window.latency_window_x", covered, total);
    void'(trigger_outcomes.outcome_cp.get_inst_coverage(covered, total));
    report_bins("trigger_outcomes.outcome_cp", covered, total);
    void'(counter_resets.kind_occupancy_x.get_inst_coverage(covered, total));
    report_bins("counter_resets.kind_occupancy_x", covered, total);
    void'(builder.event_pending_x.get_inst_coverage(covered, total));
    report_bins("builder.event_pending_x", covered, total);
    void'(trigger_patterns.pattern_cp.get_inst_coverage(covered, total));
    report_bins("trigger_patterns.pattern_cp", covered, total);
    void'(readbacks.source_cp.get_inst_coverage(covered, total));
    report_bins("readbacks.source_cp", covered, total);
    void'(injections.kind_cp.get_inst_coverage(covered, total));
    report_bins("injections.kind_cp", covered, total);
    void'(fine_modes.fine_lanes_map_tot_x.get_inst_coverage(covered, total));
    report_bins("fine_modes.fine_lanes_map_tot_x", covered, total);
    void'(fine_values.value_cp.get_inst_coverage(covered, total));
    report_bins("fine_values.value_cp", covered, total);
    void'(fine_records.offset_cp.get_inst_coverage(covered, total));
    report_bins("fine_records.offset_cp", covered, total);
    void'(fine_records.repeated_cp.get_inst_coverage(covered, total));
    report_bins("fine_records.repeated_cp", covered, total);
  end
`endif

endmodule

`ifndef TB_STANDIN
bind tb_top tb_cover u_cover (.clk_i(clk));
`endif
