// Last stage of the hit-map encoder and its output queue. The stage joins
// address, map, ToT and a trailing token into one or two fields of at most 64
// bits. A map with fine fields takes a second cycle here, in which the fine
// fields and the token go out as one or two fields of their own, so the
// joins stay 128 bits wide. The queue takes two fields a cycle and gives one.

`include "nd_assert.svh"

module nd_encoder_output
  import nd_pkg::*;
#(
    localparam int unsigned QuarterPixels = QuarterSize * QuarterSize,
    localparam int unsigned HeadWidth = 64,
    localparam int unsigned HeadLengthWidth = 6,
    localparam int unsigned TokenWidth = 32,
    localparam int unsigned TokenLengthWidth = 6,
    localparam int unsigned FineMaxBits = StampLowWidth + QuarterPixels * (1 + FineWidth),
    localparam int unsigned FineLengthWidth = $clog2(FineMaxBits + 1)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  in_valid_i,
    output logic                                  in_ready_o,
    input  logic           [       HeadWidth-1:0] head_i,
    input  logic           [ HeadLengthWidth-1:0] head_length_i,
    input  logic           [    PayloadWidth-1:0] tot_i,
    input  logic           [FieldLengthWidth-1:0] tot_length_i,
    input  logic           [     FineMaxBits-1:0] fine_i,
    input  logic           [ FineLengthWidth-1:0] fine_length_i,
    input  logic                                  has_fine_i,
    input  logic                                  has_token_i,
    input  nd_build_kind_e                        token_kind_i,
    input  logic           [      TokenWidth-1:0] token_i,
    input  logic           [TokenLengthWidth-1:0] token_length_i,
    input  nd_out_mode_t                          mode_i,
    output logic                                  out_valid_o,
    input  logic                                  out_ready_i,
    output nd_field_t                             out_field_o
);

  localparam int unsigned JoinedWidth = 2 * PayloadWidth;
  localparam int unsigned JoinedLengthWidth = 8;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueuePointerWidth = 2;
  localparam int unsigned QueueCountWidth = 3;

  // Stage 3 registers
  logic stage3_valid_q;
  logic stage3_load;
  logic stage3_has_fine_q;
  logic fine_turn_q;
  logic queue_ready;
  logic queue_push;
  logic [HeadWidth-1:0] stage3_head_q;
  logic [HeadLengthWidth-1:0] stage3_head_length_q;
  logic [PayloadWidth-1:0] stage3_tot_q;
  logic [FieldLengthWidth-1:0] stage3_tot_length_q;
  logic stage3_has_token_q;
  nd_build_kind_e stage3_token_kind_q;
  logic [TokenWidth-1:0] stage3_token_q;
  logic [TokenLengthWidth-1:0] stage3_token_length_q;
  nd_out_mode_t stage3_mode_q;
  logic [FineMaxBits-1:0] stage3_fine_q;
  logic [FineLengthWidth-1:0] stage3_fine_length_q;
  logic [TokenWidth-1:0] stage3_fine_token_q;
  logic [TokenLengthWidth-1:0] stage3_fine_token_length_q;
  logic stage3_fine_closes_q;
  logic closes;

  // An item with fine fields stays for two pushes
  assign in_ready_o = !stage3_valid_q || (queue_ready && (fine_turn_q || !stage3_has_fine_q));
  assign stage3_load = in_valid_i && in_ready_o;

  // A map with fine fields leaves its token to the second push, so the first
  // one never closes the item
  assign closes = has_token_i && ((token_kind_i == BuildEnd) || (token_kind_i == BuildMarker));

  always_ff @(posedge clk_i) begin
    if (stage3_load) begin
      stage3_head_q <= head_i;
      stage3_head_length_q <= head_length_i;
      stage3_tot_q <= tot_i;
      stage3_tot_length_q <= tot_length_i;
      stage3_has_token_q <= has_token_i && !has_fine_i;
      stage3_token_kind_q <= token_kind_i;
      stage3_token_q <= (has_token_i && !has_fine_i) ? token_i : '0;
      stage3_token_length_q <= (has_token_i && !has_fine_i) ? token_length_i : '0;
      stage3_mode_q <= mode_i;
      stage3_fine_q <= has_fine_i ? fine_i : '0;
      stage3_fine_length_q <= has_fine_i ? fine_length_i : '0;
      stage3_fine_token_q <= (has_token_i && has_fine_i) ? token_i : '0;
      stage3_fine_token_length_q <= (has_token_i && has_fine_i) ? token_length_i : '0;
      stage3_fine_closes_q <= closes && has_fine_i;
    end
  end

  // Occupancy and the turn of the fine fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage3_valid_q <= 1'b0;
      stage3_has_fine_q <= 1'b0;
      fine_turn_q <= 1'b0;
    end else begin
      if (in_ready_o) begin
        stage3_valid_q <= in_valid_i;
      end
      if (stage3_load) begin
        stage3_has_fine_q <= has_fine_i;
      end
      if (queue_push) begin
        fine_turn_q <= stage3_has_fine_q && !fine_turn_q;
      end
    end
  end

  // Join and cut into fields of at most 64 bits
  logic [JoinedWidth-1:0] joined_bits;
  logic [JoinedLengthWidth-1:0] head_tot_length;
  logic [JoinedLengthWidth-1:0] joined_length;
  logic two_fields;
  logic record_two_fields;
  logic item_opens;
  logic item_closes;
  nd_field_t first_field;
  nd_field_t second_field;
  nd_field_t record_first_field;
  nd_field_t record_second_field;

  always_comb begin
    head_tot_length = JoinedLengthWidth'(stage3_head_length_q)
        + JoinedLengthWidth'(stage3_tot_length_q);
    joined_length = head_tot_length + JoinedLengthWidth'(stage3_token_length_q);
    joined_bits = {stage3_head_q, {PayloadWidth{1'b0}}};
    joined_bits = joined_bits | ({stage3_tot_q, {PayloadWidth{1'b0}}} >> stage3_head_length_q);
    joined_bits = joined_bits
        | ({stage3_token_q, {(JoinedWidth - TokenWidth) {1'b0}}} >> head_tot_length);
    record_two_fields = (joined_length > JoinedLengthWidth'(PayloadWidth));

    item_opens = stage3_has_token_q
        && ((stage3_token_kind_q == BuildHeader) || (stage3_token_kind_q == BuildMarker));
    item_closes = stage3_has_token_q
        && ((stage3_token_kind_q == BuildEnd) || (stage3_token_kind_q == BuildMarker));

    record_first_field = '0;
    record_first_field.first = item_opens;
    record_first_field.last = item_closes && !record_two_fields;
    record_first_field.is_event = !(stage3_has_token_q && (stage3_token_kind_q == BuildMarker));
    record_first_field.mode = stage3_mode_q;
    record_first_field.length = record_two_fields ? FieldLengthWidth'(PayloadWidth)
                                                  : FieldLengthWidth'(joined_length);
    record_first_field.bits = joined_bits[JoinedWidth-1-:PayloadWidth];

    record_second_field = '0;
    record_second_field.first = 1'b0;
    record_second_field.last = item_closes;
    record_second_field.is_event = 1'b1;
    record_second_field.mode = stage3_mode_q;
    record_second_field.length =
        FieldLengthWidth'(joined_length - JoinedLengthWidth'(PayloadWidth));
    record_second_field.bits = joined_bits[PayloadWidth-1:0];
  end

  // Fine fields and the token, the second push of a map with fine fields
  logic [JoinedWidth-1:0] fine_joined_bits;
  logic [JoinedLengthWidth-1:0] fine_joined_length;
  logic fine_two_fields;
  nd_field_t fine_first_field;
  nd_field_t fine_second_field;

  always_comb begin
    fine_joined_length = JoinedLengthWidth'(stage3_fine_length_q)
        + JoinedLengthWidth'(stage3_fine_token_length_q);
    fine_joined_bits = {stage3_fine_q, {(JoinedWidth - FineMaxBits) {1'b0}}};
    fine_joined_bits = fine_joined_bits
        | ({stage3_fine_token_q, {(JoinedWidth - TokenWidth) {1'b0}}} >> stage3_fine_length_q);
    fine_two_fields = (fine_joined_length > JoinedLengthWidth'(PayloadWidth));

    fine_first_field = '0;
    fine_first_field.first = 1'b0;
    fine_first_field.last = stage3_fine_closes_q && !fine_two_fields;
    fine_first_field.is_event = 1'b1;
    fine_first_field.mode = stage3_mode_q;
    fine_first_field.length = fine_two_fields ? FieldLengthWidth'(PayloadWidth)
                                              : FieldLengthWidth'(fine_joined_length);
    fine_first_field.bits = fine_joined_bits[JoinedWidth-1-:PayloadWidth];

    fine_second_field = '0;
    fine_second_field.first = 1'b0;
    fine_second_field.last = stage3_fine_closes_q;
    fine_second_field.is_event = 1'b1;
    fine_second_field.mode = stage3_mode_q;
    fine_second_field.length =
        FieldLengthWidth'(fine_joined_length - JoinedLengthWidth'(PayloadWidth));
    fine_second_field.bits = fine_joined_bits[PayloadWidth-1:0];
  end

  assign two_fields   = fine_turn_q ? fine_two_fields : record_two_fields;
  assign first_field  = fine_turn_q ? fine_first_field : record_first_field;
  assign second_field = fine_turn_q ? fine_second_field : record_second_field;

  // Output queue: two writes and one read a cycle
  nd_field_t queue_q[QueueDepth];
  logic [QueuePointerWidth-1:0] queue_write_q, queue_write_d;
  logic [QueuePointerWidth-1:0] queue_read_q, queue_read_d;
  logic [QueueCountWidth-1:0] queue_count_q, queue_count_d;
  logic queue_pop;
  logic [QueuePointerWidth-1:0] queue_second_slot;

  assign queue_ready = (queue_count_q <= QueueCountWidth'(QueueDepth - 2));
  assign queue_push = stage3_valid_q && queue_ready;
  assign queue_pop = out_valid_o && out_ready_i;
  assign queue_second_slot = queue_write_q + 1'b1;

  always_comb begin
    queue_write_d = queue_write_q;
    queue_read_d  = queue_read_q;
    queue_count_d = queue_count_q;
    if (queue_push) begin
      queue_write_d = queue_write_q + (two_fields ? 2'd2 : 2'd1);
    end
    if (queue_pop) begin
      queue_read_d = queue_read_q + 1'b1;
    end
    queue_count_d = queue_count_q + (queue_push ? (two_fields ? 3'd2 : 3'd1) : 3'd0)
        - (queue_pop ? 3'd1 : 3'd0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
    end else begin
      queue_write_q <= queue_write_d;
      queue_read_q  <= queue_read_d;
      queue_count_q <= queue_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_push) begin
      queue_q[queue_write_q] <= first_field;
      if (two_fields) begin
        queue_q[queue_second_slot] <= second_field;
      end
    end
  end

  assign out_valid_o = (queue_count_q != '0);
  assign out_field_o = queue_q[queue_read_q];

  // Assertions
  `ND_ASSERT_KNOWN(control_known_a, {in_valid_i, out_ready_i}, clk_i, rst_ni)
  `ND_ASSERT(fine_only_with_fine_time_a, queue_push && fine_turn_q |-> stage3_mode_q.fine_time,
             clk_i, rst_ni)
  `ND_ASSERT(fine_turn_after_record_a, fine_turn_q |-> stage3_valid_q && stage3_has_fine_q, clk_i,
             rst_ni)
  `ND_ASSERT(fine_with_map_a, stage3_load && has_fine_i |-> (head_length_i != '0), clk_i, rst_ni)
  `ND_ASSERT(out_known_a, out_valid_o |-> !$isunknown(out_field_o), clk_i, rst_ni)
  `ND_ASSERT(
      out_length_in_range_a,
      out_valid_o |-> ((out_field_o.length != '0) && (out_field_o.length <= FieldLengthWidth'(PayloadWidth))),
      clk_i, rst_ni)
  `ND_ASSERT(out_unused_bits_zero_a,
             out_valid_o |-> ((out_field_o.bits << out_field_o.length) == '0), clk_i, rst_ni)
  `ND_ASSERT(joined_fits_a, stage3_valid_q |-> (joined_length <= JoinedLengthWidth'(JoinedWidth)),
             clk_i, rst_ni)
  `ND_ASSERT(fine_joined_fits_a,
             stage3_valid_q |-> (fine_joined_length <= JoinedLengthWidth'(JoinedWidth)), clk_i,
             rst_ni)
  `ND_ASSERT(head_fits_a, stage3_valid_q |-> (stage3_head_length_q <= HeadLengthWidth'(47)), clk_i,
             rst_ni)
  `ND_ASSERT(queue_count_in_range_a, queue_count_q <= QueueCountWidth'(QueueDepth), clk_i, rst_ni)
  `ND_COVER(two_fields_c, queue_push && two_fields, clk_i, rst_ni)
  `ND_COVER(fine_two_fields_c, queue_push && fine_turn_q && fine_two_fields, clk_i, rst_ni)

endmodule
