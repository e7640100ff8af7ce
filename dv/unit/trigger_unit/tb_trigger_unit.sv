// Self-checking test of nd_trigger_unit against a crossing-level model of the
// trigger, table, marker, settling and broadcast rules. The testbench plays the
// command decoder, the matrix hit-OR and the event builder.

module tb_trigger_unit;

  import nd_pkg::*;
  import nd_reg_pkg::*;

  localparam int unsigned MatrixDelay = BcastDepth - 1;
  // Crossings from building a word to the crossing it serves
  localparam longint WordLead = 2;
  // The decoder's strobe and command delays from the strobe at the chip input
  localparam int unsigned SymbolDelay = 1;
  localparam int unsigned CommandDelay = 2;
  localparam int unsigned Phases = CyclesPerCrossing;
  localparam int unsigned StrobePhase = 5;
  localparam int unsigned HitOrPhase = 8;
  localparam int unsigned HitOrLag = 3;
  localparam int unsigned OfferLimit = 8;
  localparam longint unsigned WatchdogCycles = 2000000;

  logic clk;
  logic rst_n;
  int unsigned errors;
  longint unsigned checks;
  longint cycle;

  // Strobe moved at the end of the run, by every step of the grid in turn. A
  // move by k cycles stretches the crossing in progress by k, so the strobe
  // of the moved crossing comes at its new phase 5 if it has not yet gone out
  // (k up to 3), and the next one a crossing later otherwise.
  logic realigning;
  int unsigned strobe_offset;
  int unsigned realign_checks;
  int unsigned move_step;
  int unsigned grid_offset;
  longint strobe_expected;
  longint last_strobe;
  logic [9:0] last_strobe_stamp;
  int unsigned realign_strobes;

  initial begin
    clk = 1'b0;
    forever #1.0 clk = !clk;
  end

  // Design under test
  logic symbol_stb;
  logic trig_valid;
  logic [3:0] trig_pattern;
  logic [4:0] trig_tag;
  logic bcr;
  logic ecr;
  nd_config_t config_value;
  logic timing_write;
  logic crossing_stb;
  logic [9:0] stamp;
  logic aligned;
  nd_bcast_t bcast;
  logic hitor_valid;
  logic hitor;
  logic [9:0] hitor_stamp;
  logic inject_req;
  nd_bcast_op_t inject_op;
  logic cfg_op_valid;
  nd_bcast_op_t cfg_op;
  logic cfg_op_ready;
  logic resync_req;
  logic [5:0] resync_column;
  logic [TagSeqWidth-1:0] resync_tag;
  logic resync_ack;
  logic [31:0] entry_valid;
  logic [31:0] tag_closed;
  nd_trig_entry_t [31:0] entries;
  logic emit;
  logic [4:0] emit_tag;
  logic release_valid;
  logic [4:0] release_tag;
  logic marker_pending;
  nd_marker_t marker;
  logic marker_take;
  logic [5:0] occupancy;
  logic settling;
  logic [2:0] mon_received;
  logic [2:0] mon_accepted;
  logic [2:0] mon_rejected_full;
  logic [2:0] mon_rejected_settling;
  logic [2:0] mon_self_trigger;
  logic [2:0] mon_ignored;

  nd_trigger_unit #(
      .MATRIX_DELAY(MatrixDelay),
      .SYMBOL_DELAY(SymbolDelay)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .symbol_stb_i       (symbol_stb),
      .trig_valid_i       (trig_valid),
      .trig_pattern_i     (trig_pattern),
      .trig_tag_i         (trig_tag),
      .bcr_i              (bcr),
      .ecr_i              (ecr),
      .config_i           (config_value),
      .timing_write_i     (timing_write),
      .crossing_stb_o     (crossing_stb),
      .stamp_o            (stamp),
      .aligned_o          (aligned),
      .bcast_o            (bcast),
      .hitor_valid_i      (hitor_valid),
      .hitor_i            (hitor),
      .hitor_stamp_i      (hitor_stamp),
      .inject_req_i       (inject_req),
      .inject_op_i        (inject_op),
      .cfg_op_valid_i     (cfg_op_valid),
      .cfg_op_i           (cfg_op),
      .cfg_op_ready_o     (cfg_op_ready),
      .resync_req_i       (resync_req),
      .resync_column_i    (resync_column),
      .resync_tag_i       (resync_tag),
      .resync_ack_o       (resync_ack),
      .entry_valid_o      (entry_valid),
      .tag_closed_o       (tag_closed),
      .entries_o          (entries),
      .emit_i             (emit),
      .emit_tag_i         (emit_tag),
      .release_i          (release_valid),
      .release_tag_i      (release_tag),
      .marker_pending_o   (marker_pending),
      .marker_o           (marker),
      .marker_take_i      (marker_take),
      .occupancy_o        (occupancy),
      .settling_o         (settling),
      .trig_received_o    (mon_received),
      .trig_accepted_o    (mon_accepted),
      .rejected_full_o    (mon_rejected_full),
      .rejected_settling_o(mon_rejected_settling),
      .self_trigger_o     (mon_self_trigger),
      .ignored_o          (mon_ignored)
  );

  task automatic fail(input string message);
    errors++;
    if (errors < 20) begin
      $error("cycle %0d: %s", cycle, message);
    end
  endtask

  // Crossing arithmetic, crossing n is cycles 12n to 12n+11 after reset
  function automatic longint crossing_of(input longint at_cycle);
    return at_cycle / Phases;
  endfunction

  function automatic int unsigned phase_of(input longint at_cycle);
    return int'(at_cycle % Phases);
  endfunction

  function automatic logic [9:0] stamp_of(input longint crossing);
    return 10'(crossing);
  endfunction

  // Symbol plan
  typedef enum int {
    PlanSync,
    PlanTrigger,
    PlanBcr,
    PlanEcr,
    // A trigger symbol with an ECR in the cycle of its first offer, off the
    // symbol grid, so that the table sees both in one cycle
    PlanTriggerEcr
  } plan_kind_e;

  typedef struct {
    plan_kind_e kind;
    logic [3:0] pattern;
    logic [4:0] tag;
  } plan_t;

  plan_t symbol_plan[$];

  // Offered triggers, in the order the model expects them. The L1ID is given
  // when the table takes the trigger, after any ECR of that cycle.
  typedef struct {
    logic self_made;
    logic [6:0] ext_tag;
    logic [11:0] bcid;
    logic [7:0] l1id;
    longint target;
    longint queued;
    // Cycle of an external trigger's offer, one a cycle from bit 3 down
    longint due;
  } offer_t;

  offer_t offers[$];

  // Outcome list for the end-to-end marker check
  typedef struct {
    logic accepted;
    logic [7:0] l1id;
  } outcome_t;

  outcome_t outcomes[$];

  // An event carries the marker written after it, which is empty for a count of 0
  typedef struct {
    logic is_event;
    logic [7:0] l1id;
    int unsigned count;
    logic [7:0] first_rejected;
  } output_item_t;

  output_item_t builder_output[$];

  // Model state
  logic [31:0] model_valid;
  logic [31:0] model_emitted;
  logic [31:0] model_closed;
  // Accepted triggers whose close has not reached the table
  logic [31:0] model_open;
  nd_trig_entry_t model_entry[32];
  int unsigned model_next_tag;
  int model_last_tag;
  logic [7:0] model_l1id;
  // ECRs so far, and their count when each entry was taken
  int unsigned model_ecrs;
  int unsigned entry_ecrs[32];
  longint model_bcr_crossing;
  int unsigned model_self_count;
  logic model_marker_pending;
  nd_marker_t model_marker;
  int unsigned model_latency;
  int unsigned model_window;
  int unsigned pending_latency;
  int unsigned pending_window;
  logic model_waiting;
  logic model_settling;
  int unsigned model_settle_strobes;
  longint model_blind_end;
  longint model_flush_word;
  int accepted_by_target[longint];
  longint model_target[32];
  longint close_cycle[longint];
  logic model_hitor_prev;
  logic resync_in_flight;
  longint resync_ack_cycle;
  // Closes sent so far, and the restart of the resync request as a count of them
  longint model_closes;
  longint resync_seq;
  nd_bcast_t expected_word;
  logic word_known;

  // Coverage
  int unsigned count_accepted;
  int unsigned count_full;
  int unsigned count_settle;
  int unsigned count_ignored;
  int unsigned count_self;
  int unsigned count_attached;
  int unsigned count_emit_meet;
  int unsigned count_take_meet;
  int unsigned count_closes;
  int unsigned count_flush;
  int unsigned count_inject;
  int unsigned count_resync;
  int unsigned count_cfg;
  int unsigned count_close_released;
  int unsigned count_full_open;
  int unsigned count_wait_close;
  int unsigned count_wrapped_decisions;
  // First rejection counted in an entry after an ECR, full and settling
  int unsigned count_ecr_between[2];
  // ECR in the cycle of an entry's first counted rejection, full and settling
  int unsigned count_ecr_first[2];
  int unsigned count_ecr_later;
  int unsigned count_ecr_marker;
  int unsigned count_marker_after_ecr;
  int unsigned count_window[5];
  int unsigned count_latency_seen[int unsigned];

  // Table state at the start of the next cycle, for the apply rule
  logic [31:0] entry_valid_at_start;
  longint model_accepts;
  longint accepts_at_start;

  // Stimulus state
  logic [31:0] emitted_by_builder;
  logic builder_enable;
  // Hand over before the close, as the builder does when every column is disabled
  logic emit_early;
  int unsigned emit_percent;
  int unsigned release_percent;
  int unsigned take_percent;
  int unsigned op_percent;
  int unsigned hitor_percent;
  int unsigned builder_next;
  int emit_phase;
  int unsigned release_queue[$];
  logic timing_write_request;
  logic hitor_bits[longint];
  logic extra_ecr[longint];

  // Apply the rules of one crossing edge to the model
  function automatic nd_bcast_t model_word(input longint word);
    nd_bcast_t value;
    longint first;
    longint last;
    longint decided;
    value = '0;
    value.stamp = stamp_of(word);
    first = word - longint'(model_window) + 1 - longint'(DecideDelay);
    last = word - longint'(DecideDelay);
    decided = first - longint'(model_latency);
    value.decide_valid = 1'b1;
    if (word >= model_flush_word && word < model_blind_end) begin
      value.decide_valid = 1'b0;
    end
    if (value.decide_valid) begin
      value.decide_stamp = stamp_of(decided);
      if (decided < 0 || decided >= 1024) count_wrapped_decisions++;
    end
    for (longint target = last; target >= first; target--) begin
      if (accepted_by_target.exists(target)) begin
        value.tag_count++;
        value.first_tag = 5'(accepted_by_target[target]);
      end
    end
    if (accepted_by_target.exists(first)) begin
      value.close_valid = 1'b1;
      value.close_tag   = 5'(accepted_by_target[first]);
    end
    value.flush = (word == model_flush_word);
    return value;
  endfunction

  function automatic nd_bcast_t masked_word(input nd_bcast_t value);
    nd_bcast_t masked;
    masked = value;
    if (!masked.decide_valid) masked.decide_stamp = '0;
    if (masked.tag_count == 0) masked.first_tag = '0;
    if (!masked.close_valid) masked.close_tag = '0;
    return masked;
  endfunction

  function automatic logic [2:0] pulse(input logic value);
    return value ? 3'd1 : 3'd0;
  endfunction

  // Model and checks, at every edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle = -1;
    end else begin
      longint crossing;
      int unsigned phase;
      logic [2:0] expect_received;
      logic [2:0] expect_accepted;
      logic [2:0] expect_full;
      logic [2:0] expect_settle;
      logic [2:0] expect_self;
      logic [2:0] expect_ignored;
      logic expect_ready;
      logic expect_ack;
      logic table_empty;
      logic [9:0] grid_stamp;
      cycle++;
      crossing = crossing_of(cycle);
      phase = phase_of(cycle);
      if (realigning) begin
        checks++;
        realign_checks++;
        if (aligned !== 1'b1) fail("not aligned after the moved strobe");
        if (crossing_stb !== (cycle == strobe_expected)) begin
          fail($sformatf("crossing_stb %b, expected in cycle %0d", crossing_stb, strobe_expected));
        end
        if (crossing_stb === 1'b1) begin
          realign_strobes++;
          if (cycle - last_strobe < longint'(Phases)) begin
            fail($sformatf("crossing_stb %0d cycles after the last", cycle - last_strobe));
          end
          if (stamp !== last_strobe_stamp + 10'd1) begin
            fail($sformatf("stamp %0d at the strobe after stamp %0d", stamp, last_strobe_stamp));
          end
          grid_stamp = stamp_of(crossing_of(cycle - grid_offset));
          if (stamp !== grid_stamp) begin
            fail($sformatf("stamp %0d at the strobe, expected %0d", stamp, grid_stamp));
          end
          last_strobe = cycle;
          last_strobe_stamp = stamp;
          strobe_expected = cycle + Phases;
        end
        if (symbol_stb && move_step != 0) begin
          grid_offset = strobe_offset;
          strobe_expected = cycle + StrobePhase - SymbolDelay + (move_step > 3 ? Phases : 0);
          move_step = 0;
        end
      end else begin
        expect_received = '0;
        expect_accepted = '0;
        expect_full = '0;
        expect_settle = '0;
        expect_self = '0;
        expect_ignored = '0;

        // Registered outputs against the model state
        checks++;
        if (crossing_stb !== (phase == StrobePhase)) fail("crossing_stb out of phase");
        if (stamp !== stamp_of(crossing))
          fail($sformatf("stamp %0d, expected %0d", stamp, stamp_of(crossing)));
        if (cycle >= 2 && aligned !== 1'b1) fail("not aligned after the first strobe");
        if (entry_valid !== model_valid)
          fail($sformatf("entry_valid %h, expected %h", entry_valid, model_valid));
        if (tag_closed !== model_closed)
          fail($sformatf("tag_closed %h, expected %h", tag_closed, model_closed));
        if (occupancy !== 6'($countones(model_valid))) fail($sformatf("occupancy %0d", occupancy));
        if (settling !== model_settling)
          fail($sformatf("settling %0b, expected %0b", settling, model_settling));
        for (int tag = 0; tag < 32; tag++) begin
          if (model_valid[tag] && entries[tag] !== model_entry[tag]) begin
            fail($sformatf("entry %0d is %p, expected %p", tag, entries[tag], model_entry[tag]));
          end
        end
        if (marker_pending !== model_marker_pending) fail("marker_pending differs");
        if (model_marker_pending && marker !== model_marker) begin
          fail($sformatf("marker %p, expected %p", marker, model_marker));
        end
        if (word_known && masked_word(bcast) !== masked_word(expected_word)) begin
          fail($sformatf(
               "word for crossing %0d is %p, expected %p",
               crossing + WordLead - 1 + (phase > StrobePhase),
               bcast,
               expected_word
               ));
        end

        // Ignored external triggers
        if (trig_valid && config_value.self_trigger) begin
          expect_ignored = 3'($countones(trig_pattern));
          count_ignored += $countones(trig_pattern);
        end

        // An ECR restarts the count for a trigger taken in the same cycle
        if (ecr) begin
          model_l1id = '0;
          model_ecrs++;
        end

        // The trigger offered in this cycle
        if (mon_received != 0) begin
          offer_t offer;
          logic   reject;
          logic   attach;
          if (offers.size() == 0) begin
            fail("trigger offered that the model does not expect");
          end else begin
            offer = offers.pop_front();
            if (cycle - offer.queued > OfferLimit) fail("trigger offered late");
            if (!offer.self_made && cycle != offer.due) begin
              fail($sformatf("external trigger offered in cycle %0d, expected %0d", cycle, offer.due
                   ));
            end
            offer.l1id = model_l1id;
            model_l1id++;
            expect_received = 3'd1;
            expect_self = '0;
            reject = 1'b0;
            if (model_settling) begin
              expect_settle = 3'd1;
              reject = 1'b1;
              count_settle++;
            end else if (model_valid[model_next_tag] || model_open[model_next_tag]) begin
              expect_full = 3'd1;
              reject = 1'b1;
              count_full++;
              if (!model_valid[model_next_tag]) count_full_open++;
            end
            outcomes.push_back('{accepted: !reject, l1id: offer.l1id});
            if (reject) begin
              attach = (model_last_tag >= 0) && model_valid[model_last_tag] &&
                !model_emitted[model_last_tag] && !(emit && emit_tag == 5'(model_last_tag));
              if (emit && emit_tag == 5'(model_last_tag) && model_valid[model_last_tag]) begin
                count_emit_meet++;
              end
              if (attach) begin
                count_attached++;
                if (model_entry[model_last_tag].reject_count == '0) begin
                  model_entry[model_last_tag].reject_l1id = offer.l1id;
                  if (model_ecrs != entry_ecrs[model_last_tag]) begin
                    count_ecr_between[model_settling]++;
                  end
                  if (ecr) count_ecr_first[model_settling]++;
                end else if (ecr) begin
                  count_ecr_later++;
                end
                if (model_entry[model_last_tag].reject_count != '1) begin
                  model_entry[model_last_tag].reject_count++;
                end
              end else if (model_marker_pending && !marker_take) begin
                if (ecr) count_ecr_marker++;
                model_marker.count++;
              end else begin
                if (ecr) count_ecr_marker++;
                if (marker_take) count_take_meet++;
                model_marker_pending = 1'b1;
                model_marker.first_l1id = offer.l1id;
                model_marker.count = 1;
              end
            end else begin
              expect_accepted = 3'd1;
              count_accepted++;
              if (offer.self_made) count_self++;
              model_valid[model_next_tag] = 1'b1;
              model_emitted[model_next_tag] = 1'b0;
              model_closed[model_next_tag] = 1'b0;
              model_open[model_next_tag] = 1'b1;
              model_accepts++;
              entry_ecrs[model_next_tag] = model_ecrs;
              model_entry[model_next_tag] = '{
                  ext_tag: offer.ext_tag,
                  bcid: offer.bcid,
                  l1id: offer.l1id,
                  self_trigger: offer.self_made,
                  reject_count: '0,
                  reject_l1id: '0,
                  window_start:
                  2'(
                  offer.target - longint'(model_latency) - longint'(model_window) + 1
                  )
              };
              accepted_by_target[offer.target] = int'(model_next_tag);
              model_target[model_next_tag] = offer.target;
              close_cycle[offer.target] = (offer.target + longint'(model_window) - 1 +
                longint'(DecideDelay) - WordLead + 1) * Phases + StrobePhase;
              model_last_tag = int'(model_next_tag);
              model_next_tag = (model_next_tag + 1) % 32;
            end
          end
        end else if (marker_take) begin
          model_marker_pending = 1'b0;
        end
        if (mon_received != 0 && marker_take && !model_marker_pending) begin
          fail("marker taken while the model has none");
        end
        if (mon_received == 0 && offers.size() != 0 && cycle - offers[0].queued > OfferLimit) begin
          fail("expected trigger never offered");
          void'(offers.pop_front());
        end

        // Builder hand-over and release
        if (emit) begin
          if (!model_valid[emit_tag] || (!model_closed[emit_tag] && !emit_early))
            fail("emit of an entry not closed");
          model_emitted[emit_tag] = 1'b1;
          builder_output.push_back('{is_event: 1'b1, l1id: entries[emit_tag].l1id,
                                   count: entries[emit_tag].reject_count,
                                   first_rejected: entries[emit_tag].reject_l1id});
        end
        if (marker_take) begin
          builder_output.push_back('{is_event: 1'b0, l1id: marker.first_l1id,
                                   count: marker.count, first_rejected: marker.first_l1id});
        end
        if (release_valid) begin
          model_valid[release_tag]  = 1'b0;
          model_closed[release_tag] = 1'b0;
        end

        // Self triggers from the hit-OR
        if (hitor_valid) begin
          longint hit_crossing;
          hit_crossing = crossing - HitOrLag;
          if (hitor && !model_hitor_prev && config_value.self_trigger) begin
            offer_t offer;
            offer.self_made = 1'b1;
            offer.ext_tag = 7'(model_self_count);
            offer.target = hit_crossing + longint'(model_latency) + longint'(model_window) - 1;
            offer.bcid = 12'(offer.target - model_bcr_crossing);
            offer.l1id = '0;
            offer.queued = cycle;
            offer.due = -1;
            model_self_count++;
            offers.push_back(offer);
            expect_self = 3'd1;
          end
          model_hitor_prev = hitor;
        end

        // Symbols
        if (bcr) model_bcr_crossing = crossing;
        if (trig_valid && !config_value.self_trigger) begin
          longint due;
          due = cycle + 1;
          for (int bit_index = 3; bit_index >= 0; bit_index--) begin
            if (trig_pattern[bit_index]) begin
              offer_t offer;
              offer.self_made = 1'b0;
              offer.ext_tag = {trig_tag, 2'(bit_index)};
              offer.target = crossing - 4 + (3 - bit_index);
              offer.bcid = 12'(offer.target - model_bcr_crossing);
              offer.l1id = '0;
              offer.queued = cycle;
              offer.due = due;
              due++;
              offers.push_back(offer);
            end
          end
        end

        // Close reaches the table, which marks the tag only if its entry is held
        for (int tag = 0; tag < 32; tag++) begin
          if (close_cycle.exists(
                  model_target[tag]
              ) && cycle == close_cycle[model_target[tag]] + MatrixDelay) begin
            if (!model_open[tag]) fail($sformatf("close of tag %0d, which is not open", tag));
            model_open[tag] = 1'b0;
            if (model_valid[tag] && !model_closed[tag]) begin
              model_closed[tag] = 1'b1;
              count_closes++;
            end else if (!model_valid[tag]) begin
              count_close_released++;
            end
          end
        end

        // Settling and the word for the next crossing
        table_empty = 1'b1;
        for (int tag = 0; tag < 32; tag++) begin
          if (entry_valid_at_start[tag]) table_empty = 1'b0;
        end
        // The apply also waits for the close of every accepted trigger
        if (table_empty && accepts_at_start != model_closes) begin
          table_empty = 1'b0;
          if (phase == StrobePhase && model_waiting) count_wait_close++;
        end
        expect_ready = 1'b0;
        expect_ack   = resync_in_flight && (cycle == resync_ack_cycle);
        if (phase == StrobePhase) begin
          nd_bcast_op_t op;
          nd_resync_data_t resync_data;
          longint closes_after;
          if (model_waiting && table_empty && !timing_write) begin
            model_waiting = 1'b0;
            model_latency = pending_latency;
            model_window = pending_window;
            model_flush_word = crossing + WordLead;
            model_blind_end = crossing + WordLead +
                longint'(model_latency + model_window - 1 + DecideDelay);
            model_settle_strobes = 0;
            count_flush++;
            count_window[model_window]++;
            count_latency_seen[model_latency]++;
          end else if (model_settling && !model_waiting) begin
            model_settle_strobes++;
          end
          expected_word = model_word(crossing + WordLead);
          op = '0;
          if (inject_req) begin
            op = inject_op;
            count_inject++;
          end else if (cfg_op_valid) begin
            expect_ready = 1'b1;
            op = cfg_op;
            count_cfg++;
          end else if (resync_req && !resync_in_flight) begin
            op.op = BcastResync;
            op.column = resync_column;
            resync_data = '0;
            resync_data.restart_tag = 5'(resync_seq);
            closes_after = model_closes + longint'(expected_word.close_valid);
            if (closes_after - resync_seq > 32) fail("resync restart too far behind the closes");
            if (resync_seq - closes_after > 32) fail("resync restart too far ahead of the closes");
            resync_data.closed = ClosedCountWidth'(closes_after - resync_seq);
            op.data = resync_data;
            resync_in_flight = 1'b1;
            resync_ack_cycle = (crossing + 1) * Phases + StrobePhase + MatrixDelay + 1;
            count_resync++;
            expect_ready = 1'b1;
          end else begin
            expect_ready = 1'b1;
          end
          expected_word.op = op;
          if (expected_word.close_valid) model_closes++;
          word_known = 1'b1;
        end
        if (timing_write) begin
          model_waiting  = 1'b1;
          model_settling = 1'b1;
        end else if (model_settling && !model_waiting && model_settle_strobes == SettleCrossings) begin
          model_settling = 1'b0;
        end
        if (expect_ack) resync_in_flight = 1'b0;

        // Pulses of this cycle
        if (cfg_op_ready !== expect_ready) fail("cfg_op_ready differs");
        if (resync_ack !== expect_ack) fail("resync_ack differs");
        if (mon_received !== expect_received) fail("trig_received differs");
        if (mon_accepted !== expect_accepted) fail("trig_accepted differs");
        if (mon_rejected_full !== expect_full) fail("rejected_full differs");
        if (mon_rejected_settling !== expect_settle) fail("rejected_settling differs");
        if (mon_self_trigger !== expect_self) fail("self_trigger differs");
        if (mon_ignored !== expect_ignored) fail("ignored differs");
        entry_valid_at_start = model_valid;
        accepts_at_start = model_accepts;
      end
    end
  end



  // Inputs for the next edge, driven on the falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      longint next_cycle;
      longint crossing;
      int unsigned phase;
      next_cycle = cycle + 1;
      crossing = crossing_of(next_cycle);
      phase = phase_of(next_cycle);

      // Decoder
      symbol_stb = ((next_cycle - strobe_offset) % CyclesPerSymbol == SymbolDelay);
      trig_valid = 1'b0;
      bcr = 1'b0;
      ecr = 1'b0;
      if (next_cycle % CyclesPerSymbol == CommandDelay && symbol_plan.size() != 0) begin
        plan_t plan;
        plan = symbol_plan.pop_front();
        case (plan.kind)
          PlanTrigger: begin
            trig_valid = 1'b1;
            trig_pattern = plan.pattern;
            trig_tag = plan.tag;
          end
          PlanTriggerEcr: begin
            trig_valid = 1'b1;
            trig_pattern = plan.pattern;
            trig_tag = plan.tag;
            extra_ecr[next_cycle+1] = 1'b1;
          end
          PlanBcr: bcr = 1'b1;
          PlanEcr: ecr = 1'b1;
          default: ;
        endcase
      end
      if (extra_ecr.exists(next_cycle)) begin
        ecr = 1'b1;
        extra_ecr.delete(next_cycle);
      end

      // Hit-OR of three crossings before
      hitor_valid = 1'b0;
      if (phase == HitOrPhase && crossing >= HitOrLag) begin
        hitor_valid = 1'b1;
        hitor = hitor_bits.exists(crossing - HitOrLag) ? hitor_bits[crossing-HitOrLag] : 1'b0;
        hitor_stamp = stamp_of(crossing - HitOrLag);
      end
      if (phase == 0 && hitor_percent != 0) begin
        hitor_bits[crossing] = ($urandom_range(99) < hitor_percent);
      end

      // Latency or window write
      timing_write = timing_write_request;
      timing_write_request = 1'b0;

      // Operations
      inject_req = (phase == StrobePhase) && ($urandom_range(99) < op_percent);
      inject_op = '0;
      inject_op.op = BcastInject;
      inject_op.digital = 1'($urandom);
      inject_op.width = 4'($urandom);
      inject_op.data = 16'($urandom);
      if (cfg_op_valid && cfg_op_ready) begin
        cfg_op_valid = 1'b0;
      end
      if (!cfg_op_valid && $urandom_range(999) < op_percent) begin
        cfg_op_valid = 1'b1;
        cfg_op = '0;
        cfg_op.op = BcastPixWrite;
        cfg_op.column = 6'($urandom);
        cfg_op.row = 9'($urandom);
        cfg_op.data = 16'($urandom);
      end
      if (resync_req && resync_ack) begin
        resync_req = 1'b0;
      end else if (!resync_req && $urandom_range(999) < op_percent) begin
        resync_req = 1'b1;
        resync_column = 6'($urandom_range(49));
        resync_seq = model_closes + longint'($urandom_range(40)) - 20;
        resync_tag = TagSeqWidth'(resync_seq);
      end

      // Event builder
      emit = 1'b0;
      release_valid = 1'b0;
      marker_take = 1'b0;
      if (builder_enable) begin
        if (marker_pending && $urandom_range(99) < take_percent) begin
          marker_take = 1'b1;
        end else if (!marker_pending && entry_valid[builder_next] &&
                     (tag_closed[builder_next] || emit_early) &&
                     (emit_phase < 0 || (phase == emit_phase && crossing % 4 == 0)) &&
                     !emitted_by_builder[builder_next] && $urandom_range(
                99
            ) < emit_percent) begin
          emit = 1'b1;
          emit_tag = 5'(builder_next);
          emitted_by_builder[builder_next] = 1'b1;
          release_queue.push_back(builder_next);
          builder_next = (builder_next + 1) % 32;
        end
        if (release_queue.size() != 0 && !(emit && release_queue.size() == 1) && $urandom_range(
                99
            ) < release_percent) begin
          release_valid = 1'b1;
          release_tag = 5'(release_queue.pop_front());
          emitted_by_builder[release_tag] = 1'b0;
        end
      end
    end
  end


  // Scenario helpers
  task automatic wait_crossings(input int unsigned count);
    repeat (count * Phases) @(posedge clk);
  endtask

  task automatic wait_plan_done();
    while (symbol_plan.size() != 0) @(posedge clk);
    wait_crossings(8);
  endtask

  task automatic queue_trigger(input logic [3:0] pattern);
    symbol_plan.push_back('{kind: PlanTrigger, pattern: pattern, tag: 5'($urandom)});
  endtask

  task automatic queue_ecr_trigger(input logic [3:0] pattern);
    symbol_plan.push_back('{kind: PlanTriggerEcr, pattern: pattern, tag: 5'($urandom)});
  endtask

  task automatic queue_ecr();
    symbol_plan.push_back('{kind: PlanEcr, pattern: '0, tag: '0});
  endtask

  task automatic queue_random(input int unsigned count);
    for (int unsigned n = 0; n < count; n++) begin
      int unsigned pick;
      pick = $urandom_range(99);
      if (pick < 3) symbol_plan.push_back('{kind: PlanBcr, pattern: '0, tag: '0});
      else if (pick < 6) queue_ecr();
      else if (pick < 8) queue_ecr_trigger(4'($urandom));
      else if (pick < 15) symbol_plan.push_back('{kind: PlanSync, pattern: '0, tag: '0});
      else queue_trigger(4'($urandom));
    end
  endtask

  task automatic drain();
    int unsigned guard;
    builder_enable = 1'b1;
    emit_percent = 60;
    release_percent = 60;
    take_percent = 60;
    guard = 0;
    while ((entry_valid != 0 || marker_pending || offers.size() != 0) && guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 200000) fail("table did not drain");
  endtask

  task automatic set_timing(input int unsigned latency, input int unsigned window);
    int unsigned guard;
    config_value.latency = 10'(latency);
    config_value.window_code = 2'(window - 1);
    pending_latency = latency;
    pending_window = window;
    @(negedge clk);
    timing_write_request = 1'b1;
    // Triggers during settling, table still draining
    queue_random(40);
    guard = 0;
    @(posedge clk);
    @(posedge clk);
    while (settling && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 100000) fail("settling did not end");
  endtask

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $error("watchdog: test did not finish in %0d cycles", WatchdogCycles);
    $display("TEST FAILED: watchdog");
    $finish;
  end

  initial begin
    errors = 0;
    checks = 0;
    cycle = -1;
    realigning = 1'b0;
    strobe_offset = 0;
    realign_checks = 0;
    move_step = 0;
    grid_offset = 0;
    strobe_expected = 0;
    last_strobe = 0;
    last_strobe_stamp = '0;
    realign_strobes = 0;
    rst_n = 1'b0;
    symbol_stb = 1'b0;
    trig_valid = 1'b0;
    trig_pattern = '0;
    trig_tag = '0;
    bcr = 1'b0;
    ecr = 1'b0;
    config_value = '0;
    config_value.latency = ResetLatency;
    config_value.window_code = ResetWindowCode;
    timing_write = 1'b0;
    timing_write_request = 1'b0;
    hitor_valid = 1'b0;
    hitor = 1'b0;
    hitor_stamp = '0;
    inject_req = 1'b0;
    inject_op = '0;
    cfg_op_valid = 1'b0;
    cfg_op = '0;
    resync_req = 1'b0;
    resync_column = '0;
    resync_tag = '0;
    emit = 1'b0;
    emit_tag = '0;
    release_valid = 1'b0;
    release_tag = '0;
    marker_take = 1'b0;
    emitted_by_builder = '0;
    builder_enable = 1'b1;
    emit_percent = 50;
    release_percent = 50;
    take_percent = 50;
    op_percent = 20;
    hitor_percent = 0;
    builder_next = 0;
    emit_phase = -1;

    model_valid = '0;
    model_emitted = '0;
    model_closed = '0;
    model_open = '0;
    model_closes = 0;
    resync_seq = 0;
    model_next_tag = 0;
    model_last_tag = -1;
    model_l1id = '0;
    model_ecrs = 0;
    for (int tag = 0; tag < 32; tag++) entry_ecrs[tag] = 0;
    count_ecr_between = '{0, 0};
    count_ecr_first = '{0, 0};
    count_ecr_later = 0;
    count_ecr_marker = 0;
    count_marker_after_ecr = 0;
    model_bcr_crossing = 0;
    model_self_count = 0;
    model_marker_pending = 1'b0;
    model_marker = '0;
    model_latency = ResetLatency;
    model_window = ResetWindowCode + 1;
    model_waiting = 1'b0;
    model_settling = 1'b0;
    model_settle_strobes = 0;
    model_blind_end = -1;
    model_flush_word = -1;
    model_hitor_prev = 1'b0;
    resync_in_flight = 1'b0;
    resync_ack_cycle = -1;
    word_known = 1'b0;
    entry_valid_at_start = '0;
    model_accepts = 0;
    accepts_at_start = 0;
    emit_early = 1'b0;
    count_close_released = 0;
    count_full_open = 0;
    count_wait_close = 0;
    for (int tag = 0; tag < 32; tag++) model_entry[tag] = '0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Every pattern, with extended tag and BCID per trigger
    for (int unsigned pattern = 0; pattern < 16; pattern++) begin
      queue_trigger(4'(pattern));
      symbol_plan.push_back('{kind: PlanSync, pattern: '0, tag: '0});
    end
    wait_plan_done();

    // BCR and ECR with 32 triggers outstanding
    builder_enable = 1'b0;
    repeat (8) queue_trigger(4'b1111);
    symbol_plan.push_back('{kind: PlanBcr, pattern: '0, tag: '0});
    symbol_plan.push_back('{kind: PlanEcr, pattern: '0, tag: '0});
    repeat (4) queue_trigger(4'b1111);
    wait_plan_done();
    if (entry_valid != '1) fail("table not full with the builder stopped");
    builder_enable = 1'b1;
    emit_percent = 100;
    release_percent = 100;
    repeat (6) queue_trigger(4'b1111);
    wait_plan_done();
    drain();

    // Table full with a slow builder, rejections meeting hand-overs and takes
    emit_percent = 6;
    release_percent = 20;
    take_percent = 15;
    queue_random(300);
    wait_plan_done();
    drain();

    // Hand-over of the last event in the same cycle as a settling rejection
    for (int unsigned pass = 0; pass < 4; pass++) begin
      builder_enable = 1'b0;
      queue_trigger(4'b0001);
      wait_plan_done();
      wait_crossings(12);
      pending_latency = model_latency;
      pending_window  = model_window;
      // Queue after this period's symbol, so the builder's first chance is the
      // cycle of the second rejection of the next symbol
      while (cycle % CyclesPerSymbol != 10) @(posedge clk);
      @(negedge clk);
      timing_write_request = 1'b1;
      repeat (3) queue_trigger(4'b1111);
      emit_phase = 4;
      emit_percent = 100;
      release_percent = 100;
      take_percent = 100;
      builder_enable = 1'b1;
      wait_plan_done();
      emit_phase = -1;
      while (settling) @(posedge clk);
      drain();
    end

    // ECRs while rejections join the last entry of a full table, then while
    // they start markers after the last event has been handed over
    for (int unsigned pass = 0; pass < 2; pass++) begin
      int unsigned guard;
      builder_enable = 1'b0;
      repeat (8) queue_trigger(4'b1111);
      if (pass == 0) begin
        queue_ecr();
        queue_trigger(4'b1011);
        queue_ecr_trigger(4'b1101);
      end else begin
        queue_ecr_trigger(4'b1111);
        queue_ecr();
        queue_trigger(4'b0110);
      end
      wait_plan_done();
      if (entry_valid != '1) fail("table not full with the builder stopped");
      emit_percent = 100;
      release_percent = 0;
      take_percent = 30;
      builder_enable = 1'b1;
      guard = 0;
      while (emitted_by_builder != '1 && guard < 20000) begin
        @(posedge clk);
        guard++;
      end
      if (guard >= 20000) fail("events of the full table not handed over");
      queue_ecr_trigger(4'b1111);
      queue_trigger(4'b0011);
      queue_ecr();
      queue_ecr_trigger(4'b1001);
      wait_plan_done();
      drain();
    end

    // ECRs while settling rejections join the last entry
    for (int unsigned pass = 0; pass < 2; pass++) begin
      builder_enable = 1'b0;
      queue_trigger(4'b0001);
      if (pass == 0) queue_ecr();
      wait_plan_done();
      pending_latency = model_latency;
      pending_window  = model_window;
      @(negedge clk);
      timing_write_request = 1'b1;
      if (pass == 0) begin
        queue_trigger(4'b1111);
        queue_ecr_trigger(4'b0101);
      end else begin
        queue_ecr_trigger(4'b1111);
        queue_ecr();
        queue_trigger(4'b0011);
      end
      wait_plan_done();
      emit_percent = 50;
      release_percent = 50;
      take_percent = 50;
      builder_enable = 1'b1;
      while (settling) @(posedge clk);
      drain();
    end

    // Events handed over and released before their tags close, then a
    // latency write that must wait for those closes, then every tag reused
    for (int unsigned pass = 0; pass < 2; pass++) begin
      emit_early = 1'b1;
      emit_percent = 100;
      release_percent = 100;
      take_percent = 100;
      for (int unsigned n = 0; n < 4; n++) begin
        queue_trigger(4'b0001);
        symbol_plan.push_back('{kind: PlanSync, pattern: '0, tag: '0});
      end
      if (pass == 1) begin
        // Write as soon as the first event has left
        while (entry_valid == '0) @(posedge clk);
        while (entry_valid != '0) @(posedge clk);
        symbol_plan.delete();
        set_timing(model_latency, model_window);
      end
      wait_plan_done();
      wait_crossings(16);
      emit_early = 1'b0;
      emit_percent = 50;
      release_percent = 50;
      for (int unsigned n = 0; n < 40; n++) begin
        queue_trigger(4'b0001);
        symbol_plan.push_back('{kind: PlanSync, pattern: '0, tag: '0});
      end
      wait_plan_done();
      drain();
    end

    // Self triggers with the reset latency
    config_value.self_trigger = 1'b1;
    hitor_percent = 35;
    emit_percent = 30;
    queue_random(100);
    wait_plan_done();
    hitor_percent = 0;
    wait_crossings(HitOrLag + 2);
    config_value.self_trigger = 1'b0;
    wait_crossings(ResetLatency + 20);
    drain();

    // Self triggers open for the whole latency, with their events leaving at
    // once: a tag is not taken again before the close of its last trigger
    config_value.self_trigger = 1'b1;
    emit_early = 1'b1;
    emit_percent = 100;
    release_percent = 100;
    hitor_percent = 35;
    queue_random(100);
    wait_plan_done();
    hitor_percent = 0;
    wait_crossings(HitOrLag + 2);
    config_value.self_trigger = 1'b0;
    wait_crossings(ResetLatency + 20);
    emit_early = 1'b0;
    drain();

    // Every window at the smallest and largest latency, through settling
    foreach (count_window[window]) begin
      if (window == 0) continue;
      for (int unsigned pass = 0; pass < 2; pass++) begin
        int unsigned latency;
        latency = (pass == 0) ? LatencyMin : LatencyMax;
        emit_percent = 40;
        release_percent = 40;
        take_percent = 40;
        set_timing(latency, window);
        queue_random(300);
        emit_percent = 15;
        wait_plan_done();
        drain();
      end
    end

    // End-to-end check of events and markers
    drain();
    wait_crossings(20);
    check_outcomes();

    // Strobe moved by 1 to 11 cycles, one step a symbol period apart
    op_percent = 0;
    builder_enable = 1'b0;
    // Values seen at a falling edge are checked at the next rising one
    do @(negedge clk); while (crossing_stb !== 1'b1);
    last_strobe = cycle + 1 - longint'(Phases);
    last_strobe_stamp = stamp - 10'd1;
    strobe_expected = cycle + 1;
    realigning = 1'b1;
    for (int unsigned step = 1; step < Phases; step++) begin
      do @(negedge clk); while (symbol_stb !== 1'b1);
      @(negedge clk);
      strobe_offset += step;
      move_step = step;
      wait_crossings(4 * 3);
    end
    wait_crossings(4 * 2);
    $display("%0d cycles and %0d strobes checked while the strobe moved", realign_checks,
             realign_strobes);

    $display("%0d cycles checked: %0d accepted, %0d rejected full, %0d rejected settling", checks,
             count_accepted, count_full, count_settle);
    $display("%0d self, %0d ignored, %0d attached, %0d emit meets, %0d take meets", count_self,
             count_ignored, count_attached, count_emit_meet, count_take_meet);
    $display("%0d closes, %0d flushes, %0d inject, %0d resync, %0d cfg ops, %0d wrapped decisions",
             count_closes, count_flush, count_inject, count_resync, count_cfg,
             count_wrapped_decisions);
    $display("%0d closes after the release, %0d crossings of an apply waiting for a close",
             count_close_released, count_wait_close);
    $display("%0d rejected full while the tag's last trigger was open", count_full_open);
    $display("%0d and %0d first rejections of an entry after an ECR (full, settling)",
             count_ecr_between[0], count_ecr_between[1]);
    $display("%0d and %0d of them in the ECR's cycle, %0d later ones in an ECR's cycle",
             count_ecr_first[0], count_ecr_first[1], count_ecr_later);
    $display("%0d rejections into the pending marker in an ECR's cycle", count_ecr_marker);
    $display("%0d markers after an event not from the event's l1id + 1", count_marker_after_ecr);
    if (count_ecr_between[0] == 0 || count_ecr_between[1] == 0 || count_ecr_first[0] == 0 ||
        count_ecr_first[1] == 0 || count_ecr_later == 0 || count_ecr_marker == 0 ||
        count_marker_after_ecr == 0) begin
      fail("some ECR case was never exercised");
    end
    if (count_accepted == 0 || count_full == 0 || count_settle == 0 || count_self == 0 ||
        count_ignored == 0 || count_attached == 0 || count_emit_meet == 0 ||
        count_take_meet == 0 || count_closes == 0 || count_flush != 15 || count_inject == 0 ||
        count_close_released == 0 || count_wait_close == 0 || count_full_open == 0 ||
        count_resync == 0 || count_cfg == 0 || count_wrapped_decisions == 0 ||
        realign_checks == 0) begin
      fail("some case was never exercised");
    end
    if (errors == 0 && checks != 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  // Every trigger, accepted or rejected, appears once and in order
  task automatic check_outcomes();
    int unsigned position;
    position = 0;
    foreach (builder_output[index]) begin
      output_item_t item;
      item = builder_output[index];
      if (item.is_event) begin
        while (position < outcomes.size() && !outcomes[position].accepted) begin
          fail($sformatf(
               "rejected trigger l1id %0d missing before event l1id %0d",
               outcomes[position].l1id,
               item.l1id
               ));
          position++;
        end
        if (position >= outcomes.size() || outcomes[position].l1id != item.l1id) begin
          fail($sformatf("event l1id %0d out of order", item.l1id));
        end
        position++;
        if (item.count != 0) begin
          if (position >= outcomes.size() || outcomes[position].accepted ||
              outcomes[position].l1id != item.first_rejected) begin
            fail($sformatf(
                 "marker after event l1id %0d from l1id %0d, expected %0d",
                 item.l1id,
                 item.first_rejected,
                 (position < outcomes.size()) ? int'(outcomes[position].l1id) : -1
                 ));
          end
          if (position < outcomes.size() && outcomes[position].l1id != item.l1id + 8'd1) begin
            count_marker_after_ecr++;
          end
        end
      end else begin
        if (position >= outcomes.size() || outcomes[position].accepted ||
            outcomes[position].l1id != item.l1id) begin
          fail($sformatf(
               "marker from l1id %0d, expected the rejected trigger of l1id %0d",
               item.l1id,
               (position < outcomes.size()) ? int'(outcomes[position].l1id) : -1
               ));
        end
      end
      for (int unsigned n = 0; n < item.count; n++) begin
        if (position >= outcomes.size() || outcomes[position].accepted) begin
          fail($sformatf("rejection count of l1id %0d too large", item.l1id));
        end
        position++;
      end
    end
    if (position != outcomes.size()) begin
      fail($sformatf(
           "%0d of %0d triggers never reached the output",
           outcomes.size() - position,
           outcomes.size()
           ));
    end
  endtask

endmodule
