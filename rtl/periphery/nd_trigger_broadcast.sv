// Broadcast word and settling. The matrix applies a word two crossings after it
// leaves here, so in the crossing_stb cycle of crossing c-2 the word for
// crossing c is built and registered: the stamp of c, the decision for
// stamp(c) - L - W + 1 - D_DEC with the accepted triggers for crossings
// c-W+1-D_DEC to c-D_DEC, the close of the trigger for c-W+1-D_DEC, the flush
// of an apply and one operation. Accepted triggers are in crossing order with
// consecutive tags, so the decision only looks at the four tags from the oldest
// one not yet closed. A resync carries the number of tags from its restart
// tag that have closed, counted on sequence numbers so that all 32 closed and
// none closed differ. The count is negative when the restart lies ahead of the
// closes, as it does when the builder passed a disabled column for tags that
// had not closed.

`include "nd_assert.svh"

module nd_trigger_broadcast
  import nd_pkg::*;
  import nd_reg_pkg::*;
#(
    parameter int unsigned MATRIX_DELAY = BcastDepth - 1
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            crossing_stb_i,
    input  logic         [  StampWidth-1:0]                 stamp_i,
    input  logic         [LatencyWidth-1:0]                 latency_i,
    input  logic         [ WindowWidth-1:0]                 window_code_i,
    input  logic                                            timing_write_i,
    input  logic                                            table_empty_i,
    input  logic                                            accept_i,
    input  logic         [     NumTags-1:0][StampWidth-1:0] targets_i,
    input  logic                                            inject_req_i,
    input  nd_bcast_op_t                                    inject_op_i,
    input  logic                                            cfg_op_valid_i,
    input  nd_bcast_op_t                                    cfg_op_i,
    output logic                                            cfg_op_ready_o,
    input  logic                                            resync_req_i,
    input  logic         [CoreColWidth-1:0]                 resync_column_i,
    input  logic         [ TagSeqWidth-1:0]                 resync_tag_i,
    output logic                                            resync_ack_o,
    output logic                                            settling_o,
    output logic         [  StampWidth-1:0]                 reach_o,
    output logic                                            open_triggers_o,
    output logic                                            close_set_o,
    output logic         [    TagWidth-1:0]                 close_set_tag_o,
    output nd_bcast_t                                       bcast_o
);

  localparam int unsigned Candidates = WindowMax;
  localparam int unsigned SettleCountWidth = $clog2(SettleCrossings + 1);
  localparam logic [SettleCountWidth-1:0] SettleLast = SettleCountWidth'(SettleCrossings - 1);
  localparam logic [StampWidth-1:0] DecideDelayStamp = StampWidth'(DecideDelay);
  localparam logic [StampWidth-1:0] WordLead = StampWidth'(2);
  localparam logic [LatencyWidth-1:0] LatencyLow = LatencyWidth'(LatencyMin);
  localparam logic [LatencyWidth-1:0] LatencyHigh = LatencyWidth'(LatencyMax);
  // Largest distance from the window start to a held trigger's crossing
  localparam logic [StampWidth-1:0] TargetReachMax =
      StampWidth'(LatencyMax + WindowMax - 1 + DecideDelay + WindowMax);
  localparam logic [TagSeqWidth-1:0] ClosedAll = TagSeqWidth'(NumTags);
  localparam logic [TagSeqWidth-1:0] AheadMost = -ClosedAll;

  typedef enum logic [1:0] {
    SettleIdle,
    SettleWait,
    SettleHold
  } settle_state_e;

  // Active timing
  settle_state_e settle_q;
  logic [SettleCountWidth-1:0] settle_count_q;
  logic [WindowWidth-1:0] window_code_q;
  logic [LatencyWidth-1:0] latency_q;
  logic [StampWidth-1:0] reach_q;
  logic [StampWidth-1:0] span_q;
  logic [StampWidth-1:0] blind_q;
  logic [TagWidth:0] open_count_q;
  logic apply;

  logic [LatencyWidth-1:0] latency_new;
  logic [StampWidth-1:0] reach_new;
  logic [StampWidth-1:0] span_new;

  always_comb begin
    latency_new = latency_i;
    if (latency_i < LatencyLow) begin
      latency_new = LatencyLow;
    end else if (latency_i > LatencyHigh) begin
      latency_new = LatencyHigh;
    end
  end

  assign reach_new = latency_new + StampWidth'(window_code_i);
  assign span_new = StampWidth'(window_code_i) + DecideDelayStamp;

  // An entry can be released before its tag closes, so we also wait for the
  // last close. A new span would move that close past its crossing.
  assign apply = crossing_stb_i && (settle_q == SettleWait) && table_empty_i
      && (open_count_q == '0) && !timing_write_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= SettleIdle;
      settle_count_q <= '0;
      window_code_q <= ResetWindowCode;
      latency_q <= ResetLatency;
      reach_q <= ResetLatency + StampWidth'(ResetWindowCode);
      span_q <= StampWidth'(ResetWindowCode) + DecideDelayStamp;
      blind_q <= '0;
    end else begin
      if (timing_write_i) begin
        settle_q <= SettleWait;
      end else if (apply) begin
        settle_q <= SettleHold;
        settle_count_q <= '0;
        window_code_q <= window_code_i;
        latency_q <= latency_new;
        reach_q <= reach_new;
        span_q <= span_new;
      end else if (crossing_stb_i && (settle_q == SettleHold)) begin
        settle_count_q <= settle_count_q + SettleCountWidth'(1);
        if (settle_count_q == SettleLast) begin
          settle_q <= SettleIdle;
        end
      end

      // Words whose decide stamp belongs to a crossing before the apply
      if (apply) begin
        blind_q <= reach_new + DecideDelayStamp - StampWidth'(1);
      end else if (crossing_stb_i && (blind_q != '0)) begin
        blind_q <= blind_q - StampWidth'(1);
      end
    end
  end

  assign settling_o = (settle_q != SettleIdle);
  assign reach_o = reach_q;

  // Decision and close
  logic [TagSeqWidth-1:0] close_seq_q;
  logic [TagWidth-1:0] close_ptr;
  logic [StampWidth-1:0] stamp_word;
  logic [StampWidth-1:0] window_first;
  logic [Candidates-1:0][StampWidth-1:0] candidate_q;
  logic [TagWidth:0] open_seen_q;
  logic [Candidates-1:0][StampWidth-1:0] distance;
  logic [Candidates-1:0] in_window;
  logic close;

  assign close_ptr    = close_seq_q[TagWidth-1:0];
  assign stamp_word   = stamp_i + WordLead;
  assign window_first = stamp_word - span_q;

  // Candidates, selected a cycle early
  // The select of the four targets from the close pointer has a large fan-out,
  // so we register it, with the open count of the same cycle. A trigger taken
  // in the cycle before a strobe is then not seen, which is safe because its
  // window lies more than D_DEC crossings after the decision.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_q <= '0;
      open_seen_q <= '0;
    end else begin
      for (int unsigned j = 0; j < Candidates; j++) begin
        candidate_q[j] <= targets_i[close_ptr+TagWidth'(j)];
      end
      open_seen_q <= open_count_q;
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < Candidates; j++) begin
      distance[j] = candidate_q[j] - window_first;
      in_window[j] = (open_seen_q > (TagWidth + 1)'(j)) &&
          (distance[j] <= StampWidth'(window_code_q));
    end
  end

  // Tags are in crossing order, so only a run from the oldest open tag counts
  logic [TagCountWidth-1:0] run_length;

  always_comb begin
    run_length = '0;
    for (int unsigned j = 0; j < Candidates; j++) begin
      if (in_window[j] && (run_length == TagCountWidth'(j))) begin
        run_length = TagCountWidth'(j + 1);
      end
    end
  end

  assign close = in_window[0] && (distance[0] == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_seq_q  <= '0;
      open_count_q <= '0;
    end else begin
      if (crossing_stb_i && close) begin
        close_seq_q <= close_seq_q + TagSeqWidth'(1);
      end
      open_count_q <= open_count_q + (TagWidth + 1)'(accept_i) -
          (TagWidth + 1)'(crossing_stb_i && close);
    end
  end

  assign open_triggers_o = (open_count_q != '0);

  // Closed tags from the restart tag, this word's close included. The restart
  // lies at most 32 tags either side of the close pointer.
  logic [TagSeqWidth-1:0] closed_before;
  logic [TagSeqWidth-1:0] closed_after;
  logic [ClosedCountWidth-1:0] closed_count;
  nd_resync_data_t resync_data;

  assign closed_before = close_seq_q - resync_tag_i;
  assign closed_after  = closed_before + TagSeqWidth'(1);
  assign closed_count  = close ? closed_after : closed_before;

  always_comb begin
    resync_data = '0;
    resync_data.closed = closed_count;
    resync_data.restart_tag = resync_tag_i[TagWidth-1:0];
  end

  // Operation, inject first, then configuration, then resync
  // A configuration operation never waits for a resync, so that a pixel write
  // reaches the matrix in a crossing the host can know.
  logic resync_busy_q;
  logic resync_place;
  nd_bcast_op_t op;

  assign resync_place   = resync_req_i && !resync_busy_q && !inject_req_i && !cfg_op_valid_i;
  assign cfg_op_ready_o = crossing_stb_i && !inject_req_i;

  always_comb begin
    op = '0;
    op.op = BcastNone;
    if (inject_req_i) begin
      op = inject_op_i;
    end else if (cfg_op_valid_i) begin
      op = cfg_op_i;
    end else if (resync_place) begin
      op.op = BcastResync;
      op.column = resync_column_i;
      op.data = resync_data;
    end
  end

  // Word
  nd_bcast_t bcast_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bcast_q <= '0;
    end else if (crossing_stb_i) begin
      bcast_q.stamp <= stamp_word;
      bcast_q.decide_valid <= !apply && (blind_q == '0);
      bcast_q.decide_stamp <= window_first - latency_q;
      bcast_q.first_tag <= close_ptr;
      bcast_q.tag_count <= run_length;
      bcast_q.close_valid <= close;
      bcast_q.close_tag <= close_ptr;
      bcast_q.flush <= apply;
      bcast_q.op <= op;
    end
  end

  assign bcast_o = bcast_q;

  // Edge events
  // Stage k is high k cycles after the crossing_stb cycle that brings the word
  // to its edge. The regions apply it at the end of stage MATRIX_DELAY.
  logic [MATRIX_DELAY+1:0] stage_close;
  logic [MATRIX_DELAY+1:0] stage_resync;
  logic [MATRIX_DELAY+1:0][TagWidth-1:0] stage_tag;

  assign stage_close[0] = crossing_stb_i && bcast_q.close_valid;
  assign stage_resync[0] = crossing_stb_i && (bcast_q.op.op == BcastResync);
  assign stage_tag[0] = bcast_q.close_tag;

  for (genvar k = 1; k <= MATRIX_DELAY + 1; k++) begin : gen_stage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_close[k]  <= 1'b0;
        stage_resync[k] <= 1'b0;
        stage_tag[k]    <= '0;
      end else begin
        stage_close[k]  <= stage_close[k-1];
        stage_resync[k] <= stage_resync[k-1];
        stage_tag[k]    <= stage_tag[k-1];
      end
    end
  end

  assign close_set_o = stage_close[MATRIX_DELAY];
  assign close_set_tag_o = stage_tag[MATRIX_DELAY];
  assign resync_ack_o = stage_resync[MATRIX_DELAY+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resync_busy_q <= 1'b0;
    end else if (crossing_stb_i && resync_place) begin
      resync_busy_q <= 1'b1;
    end else if (resync_ack_o) begin
      resync_busy_q <= 1'b0;
    end
  end

  // Assertions
  logic [TagWidth-1:0] last_close_q;
  logic closed_once_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_close_q  <= '0;
      closed_once_q <= 1'b0;
    end else if (crossing_stb_i && close) begin
      last_close_q  <= close_ptr;
      closed_once_q <= 1'b1;
    end
  end

  `ND_ASSERT(closes_in_tag_order_a,
             crossing_stb_i && close && closed_once_q |-> close_ptr == last_close_q + TagWidth'(1),
             clk_i, rst_ni)
  `ND_ASSERT(count_within_window_a,
             crossing_stb_i |-> run_length <= TagCountWidth'(window_code_q) + TagCountWidth'(1),
             clk_i, rst_ni)
  `ND_ASSERT(window_is_prefix_a, crossing_stb_i |-> ((in_window >> 1) & ~in_window) == '0, clk_i,
             rst_ni)
  `ND_ASSERT(open_trigger_not_passed_a,
             crossing_stb_i && (open_seen_q != '0) |-> distance[0] <= TargetReachMax, clk_i, rst_ni)
  `ND_ASSERT(open_count_bounded_a, open_count_q <= (TagWidth + 1)'(NumTags), clk_i, rst_ni)
  `ND_ASSERT(resync_not_repeated_a, resync_place && crossing_stb_i |-> !resync_busy_q, clk_i,
             rst_ni)
  `ND_ASSERT(restart_near_close_a,
             resync_req_i |-> (closed_before <= ClosedAll) || (closed_before >= AheadMost), clk_i,
             rst_ni)
  `ND_ASSERT_KNOWN(word_known_a, bcast_q, clk_i, rst_ni)
  `ND_COVER(close_c, crossing_stb_i && close, clk_i, rst_ni)
  `ND_COVER(full_window_c, crossing_stb_i && run_length == TagCountWidth'(WindowMax), clk_i, rst_ni)

endmodule
