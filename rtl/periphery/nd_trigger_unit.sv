// Trigger unit. It owns the crossing time base (phase, stamp, BCID), turns
// trigger symbols and hit-OR edges into one trigger a cycle in crossing order,
// and hands them to the trigger table. The broadcast block builds the word for
// the matrix once a crossing and runs settling after a latency or window write.

`include "nd_assert.svh"

module nd_trigger_unit
  import nd_pkg::*;
  import nd_reg_pkg::*;
#(
    // Cycles from crossing_stb to the strobe at the cores, less one
    parameter int unsigned MATRIX_DELAY = BcastDepth - 1,
    // Cycles from the strobe at the chip input to symbol_stb_i
    parameter int unsigned SYMBOL_DELAY = 1
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    symbol_stb_i,
    input  logic                                    trig_valid_i,
    input  logic           [CrossingsPerSymbol-1:0] trig_pattern_i,
    input  logic           [    SymbolTagWidth-1:0] trig_tag_i,
    input  logic                                    bcr_i,
    input  logic                                    ecr_i,
    input  nd_config_t                              config_i,
    input  logic                                    timing_write_i,
    output logic                                    crossing_stb_o,
    output logic           [        StampWidth-1:0] stamp_o,
    output logic                                    aligned_o,
    output nd_bcast_t                               bcast_o,
    input  logic                                    hitor_valid_i,
    input  logic                                    hitor_i,
    input  logic           [        StampWidth-1:0] hitor_stamp_i,
    input  logic                                    inject_req_i,
    input  nd_bcast_op_t                            inject_op_i,
    input  logic                                    cfg_op_valid_i,
    input  nd_bcast_op_t                            cfg_op_i,
    output logic                                    cfg_op_ready_o,
    input  logic                                    resync_req_i,
    input  logic           [      CoreColWidth-1:0] resync_column_i,
    input  logic           [       TagSeqWidth-1:0] resync_tag_i,
    output logic                                    resync_ack_o,
    output logic           [           NumTags-1:0] entry_valid_o,
    output logic           [           NumTags-1:0] tag_closed_o,
    output nd_trig_entry_t [           NumTags-1:0] entries_o,
    input  logic                                    emit_i,
    input  logic           [          TagWidth-1:0] emit_tag_i,
    input  logic                                    release_i,
    input  logic           [          TagWidth-1:0] release_tag_i,
    output logic                                    marker_pending_o,
    output nd_marker_t                              marker_o,
    input  logic                                    marker_take_i,
    output logic           [            TagWidth:0] occupancy_o,
    output logic                                    settling_o,
    output logic           [  MonitorStepWidth-1:0] trig_received_o,
    output logic           [  MonitorStepWidth-1:0] trig_accepted_o,
    output logic           [  MonitorStepWidth-1:0] rejected_full_o,
    output logic           [  MonitorStepWidth-1:0] rejected_settling_o,
    output logic           [  MonitorStepWidth-1:0] self_trigger_o,
    output logic           [  MonitorStepWidth-1:0] ignored_o
);

  localparam int unsigned LastPhase = CyclesPerCrossing - 1;
  localparam int unsigned StrobePhase = 5;
  localparam logic [PhaseWidth-1:0] PhaseLast = PhaseWidth'(LastPhase);
  localparam logic [PhaseWidth-1:0] PhaseStrobe = PhaseWidth'(StrobePhase);
  localparam logic [PhaseWidth-1:0] PhaseAfterSymbol = PhaseWidth'(SYMBOL_DELAY + 1);
  localparam int unsigned BitIndexWidth = $clog2(CrossingsPerSymbol);

  // Time base
  // A strobe out of step moves the grid later by 1 to 11 cycles and stretches
  // the crossing in progress to the new grid, so no crossing is added or
  // skipped. Its crossing_stb goes out once, at phase 5 of whichever grid
  // reaches it first, which keeps strobes at least a crossing apart for the
  // twelve-cycle path from each core's word copy. A strobe in phase 0 comes
  // one cycle after the counter moved on, so it takes that step back.
  logic [PhaseWidth-1:0] phase_q, phase_d;
  logic aligned_q;
  logic crossing_stb_q, crossing_stb_d;
  logic strobe_owed_q;
  logic advance;
  logic step_back;
  logic [StampWidth-1:0] stamp_q;
  logic [BcidWidth-1:0] bcid_q;
  logic [BcidWidth-1:0] bcid_now;

  always_comb begin
    if (symbol_stb_i) begin
      phase_d = PhaseAfterSymbol;
    end else if (phase_q == PhaseLast) begin
      phase_d = '0;
    end else begin
      phase_d = phase_q + PhaseWidth'(1);
    end
  end

  assign advance = aligned_q && !symbol_stb_i && (phase_q == PhaseLast);
  assign step_back = aligned_q && symbol_stb_i && (phase_q == '0);
  assign crossing_stb_d = aligned_q && strobe_owed_q && (phase_d == PhaseStrobe);
  assign bcid_now = bcr_i ? '0 : bcid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      aligned_q <= 1'b0;
      crossing_stb_q <= 1'b0;
      strobe_owed_q <= 1'b1;
      stamp_q <= '0;
      bcid_q <= '0;
    end else begin
      phase_q <= phase_d;
      aligned_q <= aligned_q || symbol_stb_i;
      crossing_stb_q <= crossing_stb_d;
      if (crossing_stb_d || step_back) begin
        strobe_owed_q <= 1'b0;
      end else if (advance) begin
        strobe_owed_q <= 1'b1;
      end
      if (advance) begin
        stamp_q <= stamp_q + StampWidth'(1);
      end else if (step_back) begin
        stamp_q <= stamp_q - StampWidth'(1);
      end
      if (bcr_i) begin
        bcid_q <= '0;
      end else if (advance) begin
        bcid_q <= bcid_q + BcidWidth'(1);
      end else if (step_back) begin
        bcid_q <= bcid_q - BcidWidth'(1);
      end
    end
  end

  assign crossing_stb_o = crossing_stb_q;
  assign stamp_o = stamp_q;
  assign aligned_o = aligned_q;

  // External triggers
  // The bits of one symbol are offered one a cycle, bit 3 first. Bit i names
  // the crossing i+1 before the symbol's crossing.
  logic settling;
  logic open_triggers;
  logic self_open_q;
  logic ignore_external;
  logic [CrossingsPerSymbol-1:0] ext_bits_q;
  logic [SymbolTagWidth-1:0] ext_tag_q;
  logic [BcidWidth-1:0] ext_bcid_q;
  logic [StampWidth-1:0] ext_stamp_q;
  logic [BitIndexWidth-1:0] ext_index;
  logic ext_valid;

  // Self triggers still open would be overtaken by external ones
  assign ignore_external = config_i.self_trigger || self_open_q;
  assign ext_valid = (ext_bits_q != '0);

  always_comb begin
    ext_index = '0;
    for (int unsigned i = 0; i < CrossingsPerSymbol; i++) begin
      if (ext_bits_q[i]) begin
        ext_index = BitIndexWidth'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ext_bits_q  <= '0;
      ext_tag_q   <= '0;
      ext_bcid_q  <= '0;
      ext_stamp_q <= '0;
    end else if (trig_valid_i) begin
      ext_bits_q  <= ignore_external ? '0 : trig_pattern_i;
      ext_tag_q   <= trig_tag_i;
      ext_bcid_q  <= bcid_now;
      ext_stamp_q <= stamp_q;
    end else if (ext_valid) begin
      ext_bits_q[ext_index] <= 1'b0;
    end
  end

  // Self triggers
  logic hitor_prev_q;
  logic self_edge;
  logic self_pending_q;
  logic [StampWidth-1:0] self_target_q;
  logic [ExtTagWidth-1:0] self_count_q;
  logic [ExtTagWidth-1:0] self_ext_tag_q;
  logic [StampWidth-1:0] reach;
  logic self_issue;

  assign self_edge  = hitor_valid_i && hitor_i && !hitor_prev_q && config_i.self_trigger;
  assign self_issue = self_pending_q && !ext_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hitor_prev_q   <= 1'b0;
      self_pending_q <= 1'b0;
      self_target_q  <= '0;
      self_count_q   <= '0;
      self_ext_tag_q <= '0;
    end else begin
      if (hitor_valid_i) begin
        hitor_prev_q <= hitor_i;
      end
      if (self_edge) begin
        self_pending_q <= 1'b1;
        self_target_q  <= hitor_stamp_i + reach;
        self_ext_tag_q <= self_count_q;
        self_count_q   <= self_count_q + ExtTagWidth'(1);
      end else if (self_issue) begin
        self_pending_q <= 1'b0;
      end
    end
  end

  // Offer to the table, external first
  logic cand_valid;
  logic cand_self;
  logic [ExtTagWidth-1:0] cand_ext_tag;
  logic [BcidWidth-1:0] cand_bcid;
  logic [StampWidth-1:0] cand_target;
  logic [StampLowWidth-1:0] cand_window_start;
  logic [StampWidth-1:0] self_ahead;
  logic accept;
  logic rejected_full;
  logic rejected_settling;

  assign self_ahead = self_target_q - stamp_q;

  always_comb begin
    cand_valid = ext_valid || self_pending_q;
    cand_self  = !ext_valid;
    if (ext_valid) begin
      cand_ext_tag = {ext_tag_q, ext_index};
      cand_bcid = ext_bcid_q - BcidWidth'(ext_index) - BcidWidth'(1);
      cand_target = ext_stamp_q - StampWidth'(ext_index) - StampWidth'(1);
    end else begin
      cand_ext_tag = self_ext_tag_q;
      cand_bcid = bcid_now + BcidWidth'(self_ahead);
      cand_target = self_target_q;
    end
  end

  // Window start
  // The decision selects the slots of stamps target - L - W + 1 to target - L,
  // with L and W - 1 in reach, and the stamps wrap at a multiple of four, so
  // the low bits of this difference are those of the first slot's stamp. Reach
  // changes only at an apply, which waits for an empty table with every
  // trigger closed and rejects triggers until long after, so every held entry
  // was taken with the reach that its decision uses.
  assign cand_window_start = cand_target[StampLowWidth-1:0] - reach[StampLowWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      self_open_q <= 1'b0;
    end else if (accept) begin
      self_open_q <= cand_self;
    end else if (!open_triggers) begin
      self_open_q <= 1'b0;
    end
  end

  // Table
  logic [NumTags-1:0][StampWidth-1:0] targets;
  logic close_set;
  logic [TagWidth-1:0] close_set_tag;

  nd_trigger_table u_table (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cand_valid_i       (cand_valid),
      .cand_self_i        (cand_self),
      .cand_ext_tag_i     (cand_ext_tag),
      .cand_bcid_i        (cand_bcid),
      .cand_target_i      (cand_target),
      .cand_window_start_i(cand_window_start),
      .settling_i         (settling),
      .ecr_i              (ecr_i),
      .accept_o           (accept),
      .rejected_full_o    (rejected_full),
      .rejected_settling_o(rejected_settling),
      .targets_o          (targets),
      .close_set_i        (close_set),
      .close_set_tag_i    (close_set_tag),
      .entry_valid_o      (entry_valid_o),
      .tag_closed_o       (tag_closed_o),
      .entries_o          (entries_o),
      .emit_i             (emit_i),
      .emit_tag_i         (emit_tag_i),
      .release_i          (release_i),
      .release_tag_i      (release_tag_i),
      .marker_pending_o   (marker_pending_o),
      .marker_o           (marker_o),
      .marker_take_i      (marker_take_i),
      .occupancy_o        (occupancy_o)
  );

  // Broadcast and settling
  nd_trigger_broadcast #(
      .MATRIX_DELAY(MATRIX_DELAY)
  ) u_broadcast (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .crossing_stb_i (crossing_stb_q),
      .stamp_i        (stamp_q),
      .latency_i      (config_i.latency),
      .window_code_i  (config_i.window_code),
      .timing_write_i (timing_write_i),
      .table_empty_i  (occupancy_o == '0),
      .accept_i       (accept),
      .targets_i      (targets),
      .inject_req_i   (inject_req_i),
      .inject_op_i    (inject_op_i),
      .cfg_op_valid_i (cfg_op_valid_i),
      .cfg_op_i       (cfg_op_i),
      .cfg_op_ready_o (cfg_op_ready_o),
      .resync_req_i   (resync_req_i),
      .resync_column_i(resync_column_i),
      .resync_tag_i   (resync_tag_i),
      .resync_ack_o   (resync_ack_o),
      .settling_o     (settling),
      .reach_o        (reach),
      .open_triggers_o(open_triggers),
      .close_set_o    (close_set),
      .close_set_tag_o(close_set_tag),
      .bcast_o        (bcast_o)
  );

  assign settling_o = settling;

  // Fields of the configuration used by other units
  logic unused_config;
  assign unused_config = ^config_i;

  // Monitor pulses
  assign trig_received_o = MonitorStepWidth'(cand_valid);
  assign trig_accepted_o = MonitorStepWidth'(accept);
  assign rejected_full_o = MonitorStepWidth'(rejected_full);
  assign rejected_settling_o = MonitorStepWidth'(rejected_settling);
  assign self_trigger_o = MonitorStepWidth'(self_edge);
  assign ignored_o = (trig_valid_i && ignore_external) ? MonitorStepWidth'($countones(
      trig_pattern_i
  )) : '0;

  // Assertions
  `ND_ASSERT(crossing_stb_spacing_a, crossing_stb_q |=> !crossing_stb_q [* CyclesPerCrossing - 1],
             clk_i, rst_ni)
  `ND_ASSERT(one_crossing_stb_per_crossing_a, advance |-> !strobe_owed_q, clk_i, rst_ni)
  `ND_ASSERT(self_edge_not_lost_a, self_edge |-> !self_pending_q || self_issue, clk_i, rst_ni)
  `ND_ASSERT(window_start_kept_a, accept || (occupancy_o != '0) |=> $stable(reach), clk_i, rst_ni)
  `ND_ASSERT(pattern_drained_a, trig_valid_i |-> !ext_valid, clk_i, rst_ni)
  `ND_ASSERT_KNOWN(time_base_known_a, {phase_q, crossing_stb_q, stamp_q, bcid_q}, clk_i, rst_ni)
  `ND_COVER(realign_c, aligned_q && symbol_stb_i && (phase_q != PhaseWidth'(SYMBOL_DELAY)), clk_i,
            rst_ni)
  `ND_COVER(realign_after_strobe_c,
            aligned_q && symbol_stb_i && !strobe_owed_q && (phase_q != PhaseWidth'(SYMBOL_DELAY)),
            clk_i, rst_ni)
  `ND_COVER(step_back_c, step_back, clk_i, rst_ni)

endmodule
