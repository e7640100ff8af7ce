// Column chain stage of one core.
// Items from the core above pass through a two-entry stage until the done
// token of the next tag arrives. The core then holds the token, blocks the
// stage above, sends its own queue entries up to its end-of-tag entry and
// passes the token on. The top core has no input and sends its queue in order,
// turning each end-of-tag entry into the token. Readbacks wait in a small
// in-order store and go in only while no token is held. A read that finds the
// store full is dropped, and a flush drops the readbacks held in the store and
// the stage, and both are counted for READBACK_DROPPED.

`include "nd_assert.svh"

module nd_core_chain
  import nd_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   flush_i,
    input  logic           [         TagWidth-1:0] restart_tag_i,
    input  logic                                   is_top_i,
    input  logic                                   queue_valid_i,
    input  nd_chain_item_t                         queue_item_i,
    output logic                                   queue_pop_o,
    input  logic                                   readback_valid_i,
    input  nd_chain_item_t                         readback_item_i,
    input  logic                                   in_valid_i,
    output logic                                   in_ready_o,
    input  nd_chain_item_t                         in_item_i,
    output logic                                   out_valid_o,
    input  logic                                   out_ready_i,
    output nd_chain_item_t                         out_item_o,
    output logic           [CoreReadDropWidth-1:0] read_dropped_o,
    output logic                                   busy_o
);

  localparam int unsigned StageDepth = ChainStageDepth;
  localparam int unsigned StageCountWidth = $clog2(StageDepth + 1);
  localparam int unsigned ItemWidth = $bits(nd_chain_item_t);
  localparam int unsigned ReadbackCountWidth = $clog2(ReadbackStoreDepth + 1);

  logic                                 stage_push;
  logic                                 stage_space;
  nd_chain_item_t                       stage_item;
  logic                                 stage_pop;
  logic           [StageCountWidth-1:0] stage_count;
  logic           [StageCountWidth-1:0] stage_count_next;

  logic holding_d, holding_q;
  logic ready_d, ready_q;
  logic           in_fire;
  logic           in_is_token;
  logic           queue_is_done;
  logic           queue_pop;
  logic           readback_send;
  logic           readback_waiting;
  logic           readback_waiting_next;
  nd_chain_item_t readback_head;
  logic [TagWidth-1:0] token_tag_d, token_tag_q;

  assign in_fire = in_valid_i && ready_q && !is_top_i;
  assign in_is_token = (in_item_i.kind == ItemDone);
  assign queue_is_done = (queue_item_i.kind == ItemDone);

  // Source selection
  always_comb begin
    stage_push = 1'b0;
    stage_item = queue_item_i;
    queue_pop = 1'b0;
    readback_send = 1'b0;
    holding_d = holding_q;

    if (in_fire) begin
      // The token is passed on at once when this core has nothing for the tag
      if (in_is_token) begin
        if (queue_valid_i && queue_is_done) begin
          stage_push = 1'b1;
          stage_item = queue_item_i;
          queue_pop  = 1'b1;
        end else begin
          holding_d = 1'b1;
        end
      end else begin
        stage_push = 1'b1;
        stage_item = in_item_i;
      end
    end else if (readback_waiting && !holding_q && !ready_q && stage_space) begin
      stage_push = 1'b1;
      stage_item = readback_head;
      readback_send = 1'b1;
    end else if ((holding_q || is_top_i) && queue_valid_i && stage_space) begin
      stage_push = 1'b1;
      stage_item = queue_item_i;
      queue_pop  = 1'b1;
      holding_d  = !queue_is_done;
    end
  end

  // Readback store
  // The store's ready is its registered full flag, which does not see a send in
  // the same cycle, so a read that meets a full store is dropped even if the
  // head leaves in that cycle.
  logic                          store_ready;
  logic                          store_push;
  logic [ReadbackCountWidth-1:0] store_count;

  assign store_push = readback_valid_i && store_ready && !flush_i;
  assign readback_waiting_next = (store_count > ReadbackCountWidth'(readback_send)) || store_push;

  nd_fifo #(
      .WIDTH(ItemWidth),
      .DEPTH(ReadbackStoreDepth)
  ) u_readback_store (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (store_push),
      .in_ready_o (store_ready),
      .in_data_i  (readback_item_i),
      .out_valid_o(readback_waiting),
      .out_ready_i(readback_send),
      .out_data_o (readback_head),
      .count_o    (store_count)
  );

  logic read_full;

  assign read_full = readback_valid_i && !store_ready && !flush_i;

  // Readbacks held
  // Readbacks move from the store to the stage inside the core, so only reads
  // stored, readbacks from the core above and readbacks to the core below
  // change the count. As for records, a flush drops a readback taken from
  // above in that cycle.
  logic [CoreReadDropWidth-1:0] reads_held_d, reads_held_q;
  logic [CoreReadDropWidth-1:0] reads_held_next;
  logic read_from_above;
  logic read_to_below;

  assign read_from_above = in_fire && (in_item_i.kind == ItemReadback);
  assign read_to_below = out_valid_o && out_ready_i && (out_item_o.kind == ItemReadback);
  assign reads_held_next = reads_held_q + CoreReadDropWidth'(store_push)
      + CoreReadDropWidth'(read_from_above) - CoreReadDropWidth'(read_to_below);
  assign reads_held_d = flush_i ? '0 : reads_held_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_held_q <= '0;
    end else begin
      reads_held_q <= reads_held_d;
    end
  end

  assign read_dropped_o = (flush_i ? reads_held_next : '0) + CoreReadDropWidth'(read_full);

  // Input ready for the next cycle
  // The stage above sees a registered ready, so a slot is kept free for its
  // item whatever the stage below does in the next cycle.
  assign stage_count_next = stage_count + StageCountWidth'(stage_push)
      - StageCountWidth'(stage_pop);
  assign ready_d = !holding_d && !readback_waiting_next && !is_top_i
      && (stage_count_next < StageCountWidth'(StageDepth));

  // Token order
  always_comb begin
    token_tag_d = token_tag_q;
    if (stage_push && (stage_item.kind == ItemDone)) begin
      token_tag_d = token_tag_q + 1'b1;
    end
    if (flush_i) begin
      token_tag_d = restart_tag_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holding_q <= 1'b0;
      ready_q <= 1'b0;
      token_tag_q <= '0;
    end else if (flush_i) begin
      holding_q <= 1'b0;
      ready_q <= !is_top_i;
      token_tag_q <= token_tag_d;
    end else begin
      holding_q <= holding_d;
      ready_q <= ready_d;
      token_tag_q <= token_tag_d;
    end
  end

  // Elastic stage
  logic stage_ready;

  nd_fifo #(
      .WIDTH(ItemWidth),
      .DEPTH(StageDepth)
  ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (stage_push && !flush_i),
      .in_ready_o (stage_ready),
      .in_data_i  (stage_item),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_item_o),
      .count_o    (stage_count)
  );

  assign stage_space = stage_ready;
  assign stage_pop = out_valid_o && out_ready_i;
  assign queue_pop_o = queue_pop && !flush_i;
  assign in_ready_o = ready_q;
  assign busy_o = holding_q || readback_waiting || out_valid_o || (!ready_q && !is_top_i);

  // Assertions
  `ND_ASSERT(no_push_when_full_a, stage_push |-> stage_space, clk_i, rst_ni)
  `ND_ASSERT(token_order_a,
             (stage_push && (stage_item.kind == ItemDone)) |-> (stage_item.tag == token_tag_q),
             clk_i, rst_ni)
  `ND_ASSERT(
      token_matches_queue_a,
      (in_fire && in_is_token && queue_valid_i && queue_is_done) |-> (queue_item_i.tag == in_item_i.tag),
      clk_i, rst_ni)
  `ND_ASSERT(no_token_while_holding_a, in_fire |-> !holding_q, clk_i, rst_ni)
  `ND_ASSERT(top_has_no_input_a, is_top_i |-> !in_valid_i, clk_i, rst_ni)
  `ND_ASSERT(out_held_a, (out_valid_o && !out_ready_i && !flush_i) |=> (out_valid_o && $stable
                         (out_item_o)), clk_i, rst_ni)
  `ND_ASSERT_KNOWN(control_known_a, {flush_i, in_valid_i, out_ready_i, queue_valid_i,
                                     readback_valid_i}, clk_i, rst_ni)
  `ND_COVER(token_held_c, holding_q && !queue_valid_i, clk_i, rst_ni)
  `ND_COVER(token_forwarded_c, in_fire && in_is_token && queue_valid_i && queue_is_done, clk_i,
            rst_ni)
  `ND_COVER(readback_inserted_c, readback_send, clk_i, rst_ni)
  `ND_COVER(readback_follows_send_c, readback_valid_i && readback_send, clk_i, rst_ni)

  // Readback store
  `ND_ASSERT(readback_item_kind_a, readback_valid_i |-> (readback_item_i.kind == ItemReadback),
             clk_i, rst_ni)
  `ND_ASSERT(readback_stored_or_dropped_a,
             (readback_valid_i && !flush_i) |-> (store_push != read_full), clk_i, rst_ni)
  `ND_ASSERT(readback_dropped_when_full_a,
             read_full |-> (store_count == ReadbackCountWidth'(ReadbackStoreDepth)), clk_i, rst_ni)
  `ND_ASSERT(
      reads_held_cover_store_a,
      (store_count <= reads_held_q) && (reads_held_q <= store_count + CoreReadDropWidth'(stage_count)),
      clk_i, rst_ni)
  `ND_ASSERT(reads_held_never_below_zero_a, !(read_to_below && (reads_held_q == '0)), clk_i, rst_ni)
  `ND_ASSERT(readback_blocks_input_a, readback_waiting |-> !ready_q, clk_i, rst_ni)
  `ND_ASSERT(readback_head_kind_a, readback_waiting |-> (readback_head.kind == ItemReadback),
             clk_i, rst_ni)
  `ND_ASSERT(readback_sent_when_free_a,
             (readback_waiting && !holding_q && stage_space && !in_fire) |-> readback_send, clk_i,
             rst_ni)
  `ND_COVER(readback_queued_behind_c, readback_valid_i && readback_waiting, clk_i, rst_ni)
  `ND_COVER(readback_store_full_c, store_count == ReadbackCountWidth'(ReadbackStoreDepth), clk_i,
            rst_ni)
  `ND_COVER(readback_dropped_c, read_full, clk_i, rst_ni)
  `ND_COVER(flush_drops_reads_c, flush_i && (reads_held_next != '0), clk_i, rst_ni)

endmodule
