// End-of-column buffer at the bottom of one core column.
// Items from the bottom core arrive against credits: the column holds one
// credit per free entry and returns one through credit_o for every entry that
// leaves. Records and done markers wait at the head for the event builder,
// while a readback item at the head is moved into its own holding register for
// the readback arbiter, so it never blocks the builder. A running count of the
// pixel hits held gives the hits a flush drops.

`include "nd_assert.svh"

module nd_eoc_buffer
  import nd_pkg::*;
#(
    parameter int unsigned DEPTH = 32,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1),
    localparam int unsigned HitsWidth = $clog2((DEPTH + 1) * RegionPixels + 1)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            flush_i,
    input  logic                            in_valid_i,
    input  nd_chain_item_t                  in_item_i,
    output logic                            credit_o,
    output logic           [CountWidth-1:0] held_o,
    output logic           [ HitsWidth-1:0] hits_dropped_o,
    output logic                            eoc_valid_o,
    output nd_chain_item_t                  eoc_item_o,
    input  logic                            eoc_pop_i,
    output logic                            readback_valid_o,
    output nd_chain_item_t                  readback_item_o,
    input  logic                            readback_ready_i
);

  localparam int unsigned ItemWidth = $bits(nd_chain_item_t);

  logic in_ready;
  logic head_valid;
  nd_chain_item_t head_item;
  logic [CountWidth-1:0] count;
  logic head_is_readback;
  logic move_readback;
  logic pop;
  logic credit_d, credit_q;
  logic readback_valid_d, readback_valid_q;
  nd_chain_item_t readback_item_q;

  // Storage
  nd_fifo #(
      .WIDTH(ItemWidth),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_item_i),
      .out_valid_o(head_valid),
      .out_ready_i(pop),
      .out_data_o (head_item),
      .count_o    (count)
  );

  // Head steering
  assign head_is_readback = head_valid && (head_item.kind == ItemReadback);
  assign move_readback = head_is_readback && !readback_valid_q;
  assign pop = (eoc_pop_i && !head_is_readback) || move_readback;

  assign eoc_valid_o = head_valid && !head_is_readback;
  assign eoc_item_o = head_item;

  // Readback holding register
  // It is left alone by a flush, because a readback answers a configuration
  // request and owes nothing to the tag state that the resync clears.
  always_comb begin
    readback_valid_d = readback_valid_q;
    if (move_readback) begin
      readback_valid_d = 1'b1;
    end else if (readback_ready_i) begin
      readback_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readback_valid_q <= 1'b0;
    end else begin
      readback_valid_q <= readback_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (move_readback) begin
      readback_item_q <= head_item;
    end
  end

  assign readback_valid_o = readback_valid_q;
  assign readback_item_o = readback_item_q;

  // Credit return
  // A flush empties the buffer and the column refills its credits at the same
  // edge, so a credit for an entry popped in the flush cycle is not returned.
  assign credit_d = pop && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= credit_d;
    end
  end

  assign credit_o = credit_q;
  assign held_o   = count + CountWidth'(credit_q);

  // Hits held
  // A flush drops the entries and the item arriving in its cycle, but not the
  // head the builder pops in that cycle.
  logic [RegionHitCountWidth-1:0] in_hits;
  logic [RegionHitCountWidth-1:0] head_hits;
  logic [HitsWidth-1:0] hits_in;
  logic [HitsWidth-1:0] hits_out;
  logic [HitsWidth-1:0] hits_next;
  logic [HitsWidth-1:0] hits_held_d, hits_held_q;
  logic [HitsWidth-1:0] hits_dropped_d, hits_dropped_q;

  assign in_hits = nd_record_hits(in_item_i.tot);
  assign head_hits = nd_record_hits(head_item.tot);
  assign hits_in = (in_valid_i && (in_item_i.kind == ItemRecord)) ? HitsWidth'(in_hits) : '0;
  assign hits_out = (pop && (head_item.kind == ItemRecord)) ? HitsWidth'(head_hits) : '0;
  assign hits_next = hits_held_q + hits_in - hits_out;
  assign hits_held_d = flush_i ? '0 : hits_next;
  assign hits_dropped_d = flush_i ? hits_next : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hits_held_q <= '0;
      hits_dropped_q <= '0;
    end else begin
      hits_held_q <= hits_held_d;
      hits_dropped_q <= hits_dropped_d;
    end
  end

  assign hits_dropped_o = hits_dropped_q;

  // Assertions
  `ND_ASSERT(push_has_room_a, in_valid_i |-> in_ready, clk_i, rst_ni)
  `ND_ASSERT(pop_has_item_a, eoc_pop_i |-> eoc_valid_o, clk_i, rst_ni)
  `ND_ASSERT(held_in_range_a, held_o <= CountWidth'(DEPTH), clk_i, rst_ni)
  `ND_ASSERT(flush_empties_a, flush_i |=> (count == '0) && !credit_q, clk_i, rst_ni)
  `ND_ASSERT_KNOWN(control_known_a, {flush_i, in_valid_i, eoc_pop_i, readback_ready_i}, clk_i,
                   rst_ni)
  `ND_ASSERT_HANDSHAKE(readback_handshake_a, readback_valid_o, readback_ready_i, readback_item_o,
                       clk_i, rst_ni)
  `ND_ASSERT(head_held_a, (eoc_valid_o && !eoc_pop_i && !flush_i) |=> (eoc_valid_o && $stable
                          (eoc_item_o)), clk_i, rst_ni)
  `ND_ASSERT(hits_empty_a, (count == '0) |-> (hits_held_q == '0), clk_i, rst_ni)
  `ND_ASSERT(hits_in_range_a, hits_held_q <= HitsWidth'(RegionPixels) * HitsWidth'(count), clk_i,
             rst_ni)
  `ND_ASSERT(hits_never_below_zero_a, hits_out <= hits_held_q, clk_i, rst_ni)
  `ND_COVER(full_c, count == CountWidth'(DEPTH), clk_i, rst_ni)
  `ND_COVER(flush_drops_hits_c, flush_i && (hits_next != '0), clk_i, rst_ni)
  `ND_COVER(flush_keeps_popped_c, flush_i && (hits_out != '0), clk_i, rst_ni)
  `ND_COVER(readback_waits_c, readback_valid_o && !readback_ready_i && head_is_readback, clk_i,
            rst_ni)

endmodule
