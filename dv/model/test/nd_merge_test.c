/* Unit tests of the merging rules in the stream decoder and the reference model */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../nd_model.h"
#include "../nd_model_priv.h"
#include "nd_test_encoder.h"

enum { ROWS = 16, COLS = 16, CHIP = 2 };

#define SCRAMBLER_START ((1ULL << 58) - 1)
#define IDLE ((unsigned long long)ND_BLOCK_IDLE << 56)
#define LAYOUT_IDLE (IDLE | 1)

static long failures;

static void expect(int condition, const char *what) {
  if (!condition) {
    failures++;
    printf("FAIL: %s\n", what);
  }
}

/* The event of the data format's example: tag 4 in bit position 3, BCID 0x123, L1ID 7, one hit
   at row 5 column 10 with ToT 3 */
static void example_event(test_item_t *item, int source_field) {
  memset(item, 0, sizeof(*item));
  item->mode.bcid_enable = 1;
  item->mode.l1id_enable = 1;
  item->mode.source_field = (unsigned)source_field;
  item->ext_tag = 0x13;
  item->bcid = 0x123;
  item->l1id = 7;
  item->record_count = 1;
  item->records[0].column = 1;
  item->records[0].quarter_row = 1;
  item->records[0].map = 1u << 6;
  item->records[0].tot[6] = 3;
}

/* An event of several records, so that its stream takes a few payloads */
static void long_event(test_item_t *item, unsigned ext_tag, int records) {
  memset(item, 0, sizeof(*item));
  item->mode.bcid_enable = 1;
  item->mode.l1id_enable = 1;
  item->mode.source_field = 1;
  item->ext_tag = ext_tag;
  item->bcid = 0x200 + ext_tag;
  item->l1id = ext_tag;
  item->record_count = records;
  for (int r = 0; r < records; r++) {
    item->records[r].column = r;
    item->records[r].quarter_row = r % 4;
    item->records[r].half = r % 2;
    item->records[r].map = 0x8421u >> (r % 4);
    for (int pixel = 0; pixel < 16; pixel++) item->records[r].tot[pixel] = 1 + (unsigned)(r + pixel) % 15;
  }
}

static long item_stream(test_item_t *item, unsigned number, unsigned long long *payloads) {
  return stream_payloads(&item->mode, number, item, 1, payloads);
}

static int same_event(const nd_item_t *seen, const test_item_t *sent) {
  if (seen->kind != ND_ITEM_EVENT || seen->ext_tag != sent->ext_tag || seen->bcid != sent->bcid ||
      seen->l1id != sent->l1id)
    return 0;
  long hits = 0;
  for (int r = 0; r < sent->record_count; r++) hits += __builtin_popcount(sent->records[r].map);
  return seen->hits.size == hits;
}

/*
 * Source field layout, worked by hand from the data format. The example event as stream 0 of
 * the chip's own data with source_field on: new-stream 1, source 00, stream number 0000, then
 * the extended header 11 0 0 000 1 1 00 0 1 (lane code 0, fine_time 0, source_field 1) and the
 * event as in the example. The first payload gives 57 bits to the stream and the second 61:
 * 0x8183193048C1D820 and 0x0A23000000000000. Forwarded from input 0 the same payloads carry
 * source 1 in bits 62:61. As stream 2 forwarded from input 1 they are 0xC583193048C1D820 and
 * 0x4A23000000000000.
 */
static void test_layout_example(void) {
  unsigned long long own[2] = {0x8183193048C1D820ULL, 0x0A23000000000000ULL};
  unsigned long long payloads[4];
  test_item_t item;
  nd_decoder_t decoder;
  unsigned long long state = SCRAMBLER_START;
  long errors, count;

  example_event(&item, 1);
  count = item_stream(&item, 0, payloads);
  expect(count == 2 && payloads[0] == own[0] && payloads[1] == own[1],
         "the test encoder must give the hand-worked source field payloads");

  nd_error_clear();
  nd_decoder_init(&decoder);
  nd_decoder_frame(&decoder, 0, ND_SYNC_CONTROL, nd_scramble(&state, LAYOUT_IDLE), 10);
  nd_decoder_frame(&decoder, 0, ND_SYNC_DATA, nd_scramble(&state, own[0]), 11);
  nd_decoder_frame(&decoder, 0, ND_SYNC_DATA, nd_scramble(&state, own[1]), 12);
  nd_decoder_frame(&decoder, 0, ND_SYNC_DATA, nd_scramble(&state, own[0] | 1ULL << 61), 13);
  nd_decoder_frame(&decoder, 0, ND_SYNC_DATA, nd_scramble(&state, own[1] | 1ULL << 61), 14);
  nd_decoder_parse(&decoder, 1);
  errors = nd_error_count();
  expect(errors == 0, "the source field example must decode without errors");
  expect(decoder.items.size == 1 && same_event(&decoder.items.data[0], &item) &&
             decoder.items.data[0].mode.source_field == 1 &&
             decoder.items.data[0].hits.data[0].row == 5 &&
             decoder.items.data[0].hits.data[0].col == 10 &&
             decoder.items.data[0].hits.data[0].tot == 3,
         "the source field example must give the example's event as the chip's own");
  expect(decoder.forward_items.size == 1 && decoder.forward_items.data[0].source == 1 &&
             same_event(&decoder.forward_items.data[0], &item),
         "the forwarded copy must give the same event from source 1");
  expect(decoder.forward_streams.size == 1 &&
             decoder.forward_streams.data[0].status == ND_STREAM_ENDED,
         "the forwarded copy must be one stream closed at its end item");
  nd_decoder_free(&decoder);

  /* The same event as stream 2, forwarded from input 1 with source 2 */
  nd_error_clear();
  state = SCRAMBLER_START;
  nd_decoder_init(&decoder);
  nd_decoder_frame(&decoder, 0, ND_SYNC_CONTROL, nd_scramble(&state, LAYOUT_IDLE), 10);
  nd_decoder_frame(&decoder, 0, ND_SYNC_DATA, nd_scramble(&state, 0xC583193048C1D820ULL), 11);
  nd_decoder_frame(&decoder, 0, ND_SYNC_DATA, nd_scramble(&state, 0x4A23000000000000ULL), 12);
  nd_decoder_parse(&decoder, 1);
  expect(nd_error_count() == 0 && decoder.forward_items.size == 1 &&
             decoder.forward_items.data[0].source == 2 &&
             same_event(&decoder.forward_items.data[0], &item) &&
             decoder.forward_streams.data[0].number == 2,
         "stream 2 forwarded with source 2 must decode to the example's event");
  count = item_stream(&item, 2, payloads);
  expect(count == 2 && (payloads[0] | 2ULL << 61) == 0xC583193048C1D820ULL &&
             (payloads[1] | 2ULL << 61) == 0x4A23000000000000ULL,
         "the test encoder must give the forwarded payloads of stream 2");
  nd_decoder_free(&decoder);

  /* Without the layout idle frame the lane is read as 63-bit payloads, which must not pass */
  nd_error_clear();
  state = SCRAMBLER_START;
  nd_decoder_init(&decoder);
  nd_decoder_frame(&decoder, 0, ND_SYNC_CONTROL, nd_scramble(&state, IDLE), 10);
  nd_decoder_frame(&decoder, 0, ND_SYNC_DATA, nd_scramble(&state, own[0]), 11);
  nd_decoder_frame(&decoder, 0, ND_SYNC_DATA, nd_scramble(&state, own[1]), 12);
  nd_decoder_parse(&decoder, 1);
  expect(nd_error_count() > 0 || decoder.items.size != 1 ||
             !same_event(&decoder.items.data[0], &item),
         "source field payloads on a lane whose layout is off must be reported");
  nd_decoder_free(&decoder);
}

/* Frames of one lane as the decoder sees them */
typedef struct {
  nd_decoder_t *decoder;
  int lane;
  unsigned long long state;
} lane_t;

static void send(lane_t *lane, unsigned sync, unsigned long long plain, long crossing) {
  nd_decoder_frame(lane->decoder, lane->lane, sync, nd_scramble(&lane->state, plain), crossing);
}

/*
 * A cut stream: source 1's stream 0 is forwarded up to its second payload, then a cut frame
 * for source 1 closes it, and stream 1 follows whole. Only stream 1's event counts. Without
 * the cut frame the next stream's new-stream payload stands inside stream 0.
 */
static long run_cut_stream(int with_cut, long *cut_streams, long *events) {
  nd_decoder_t decoder;
  lane_t lane = {&decoder, 0, SCRAMBLER_START};
  unsigned long long first[16], second[16];
  test_item_t item;
  long count_first, count_second, crossing = 20;
  nd_error_clear();
  nd_decoder_init(&decoder);
  long_event(&item, 0x21, 8);
  count_first = item_stream(&item, 0, first);
  long_event(&item, 0x22, 3);
  count_second = item_stream(&item, 1, second);

  send(&lane, ND_SYNC_CONTROL, LAYOUT_IDLE, 10);
  for (long k = 0; k < 2 && k < count_first; k++)
    send(&lane, ND_SYNC_DATA, first[k] | 1ULL << 61, crossing++);
  if (with_cut) send(&lane, ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_CUT << 56 | 1, crossing++);
  send(&lane, ND_SYNC_CONTROL, LAYOUT_IDLE, crossing++);
  for (long k = 0; k < count_second; k++)
    send(&lane, ND_SYNC_DATA, second[k] | 1ULL << 61, crossing++);
  nd_decoder_parse(&decoder, 1);
  *cut_streams = 0;
  for (long n = 0; n < decoder.forward_streams.size; n++)
    *cut_streams += decoder.forward_streams.data[n].status == ND_STREAM_CUT;
  *events = decoder.forward_items.size;
  expect(count_first > 3, "the long event must take more than three payloads");
  nd_decoder_free(&decoder);
  return nd_error_count();
}

/*
 * A stream cut after any of its payloads. The cut may fall inside an absolute row, a column
 * number or a timeout column, whose read then ends early, and it must close the stream as cut
 * with no error. The first event's map size moves the second event's fields across the payload
 * boundaries, and the second event jumps rows and columns and has a timeout.
 */
static long run_cut_anywhere(long *cut_runs, long *whole_events) {
  static const int columns[6] = {0, 0, 2, 2, 5, 7};
  static const int rows[6] = {1, 5, 3, 9, 0, 2};
  nd_decoder_t decoder;
  test_item_t items[2];
  unsigned long long payloads[16];
  long errors = 0;
  *cut_runs = 0;
  *whole_events = 0;
  for (unsigned variant = 0; variant < 16; variant++) {
    long count;
    long_event(&items[0], 0x40 + variant, 1);
    items[0].records[0].map = (1u << (variant + 1)) - 1u;
    long_event(&items[1], 0x50 + variant, 6);
    for (int r = 0; r < 6; r++) {
      items[1].records[r].column = columns[r];
      items[1].records[r].quarter_row = rows[r];
    }
    items[1].timeout_count = 1;
    items[1].timeout_column[0] = 4;
    items[1].timeout_after[0] = 4;
    count = stream_payloads(&items[0].mode, variant, items, 2, payloads);

    for (long cut = 1; cut <= count; cut++) {
      lane_t lane = {&decoder, 0, SCRAMBLER_START};
      long crossing = 20;
      nd_error_clear();
      nd_decoder_init(&decoder);
      send(&lane, ND_SYNC_CONTROL, LAYOUT_IDLE, 10);
      for (long k = 0; k < cut; k++) send(&lane, ND_SYNC_DATA, payloads[k] | 1ULL << 61, crossing++);
      if (cut < count) send(&lane, ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_CUT << 56 | 1, crossing++);
      nd_decoder_parse(&decoder, 1);
      errors += nd_error_count();
      if (cut < count) {
        *cut_runs += decoder.forward_streams.size == 1 &&
                     decoder.forward_streams.data[0].status == ND_STREAM_CUT;
      } else {
        *whole_events += decoder.forward_items.size == 2 &&
                         same_event(&decoder.forward_items.data[0], &items[0]) &&
                         same_event(&decoder.forward_items.data[1], &items[1]);
      }
      nd_decoder_free(&decoder);
    }
  }
  return errors;
}

/*
 * Two sources and the chip's own data interleaved payload by payload on lane 0. Each source's
 * stream is followed on its own, and the chip's own stream is rebuilt from source 0 alone.
 * The fault sends one payload of source 1 with source 2. The decoder alone cannot always tell,
 * but neither source's event may then come out whole (the chip-level check compares each
 * forwarded payload with its input).
 */
static long run_interleaved(int fault, long *own, long *forwarded) {
  nd_decoder_t decoder;
  lane_t lane = {&decoder, 0, SCRAMBLER_START};
  unsigned long long streams[3][16];
  long counts[3], crossing = 20, left = 1;
  test_item_t item[3];
  nd_error_clear();
  nd_decoder_init(&decoder);
  long_event(&item[0], 0x30, 5);
  long_event(&item[1], 0x31, 6);
  long_event(&item[2], 0x32, 7);
  for (int s = 0; s < 3; s++) counts[s] = item_stream(&item[s], s == 0 ? 0 : (unsigned)s + 3, streams[s]);

  send(&lane, ND_SYNC_CONTROL, LAYOUT_IDLE, 10);
  for (long k = 0; left; k++) {
    left = 0;
    for (int s = 0; s < 3; s++) {
      unsigned long long source = (unsigned long long)s;
      if (k >= counts[s]) continue;
      left = 1;
      if (fault && s == 1 && k == 1) source = 2;
      send(&lane, ND_SYNC_DATA, streams[s][k] | source << 61, crossing++);
    }
  }
  nd_decoder_parse(&decoder, 1);
  *own = decoder.items.size == 1 && same_event(&decoder.items.data[0], &item[0]);
  *forwarded = 0;
  for (long i = 0; i < decoder.forward_items.size; i++) {
    const nd_item_t *seen = &decoder.forward_items.data[i];
    *forwarded += seen->source >= 1 && seen->source <= 2 && same_event(seen, &item[seen->source]);
  }
  nd_decoder_free(&decoder);
  return nd_error_count();
}

/*
 * A lane move: source 1's stream 5 goes on lane 1 and stream 6 on lane 2, whose link to the
 * receiver is shorter, so stream 6 is taken first. Each stream is closed by its end item alone,
 * and the source's streams come out in stream number order. The fault leaves off stream 5's
 * last payload with no cut frame, so the stream is never closed.
 */
static long run_lane_move(int fault, long *ordered) {
  nd_decoder_t decoder;
  lane_t lanes[3] = {{&decoder, 0, SCRAMBLER_START}, {&decoder, 1, SCRAMBLER_START},
                     {&decoder, 2, SCRAMBLER_START}};
  unsigned long long early[16], late[16];
  long count_early, count_late;
  test_item_t item;
  nd_error_clear();
  nd_decoder_init(&decoder);
  long_event(&item, 0x40, 6);
  count_early = item_stream(&item, 5, early);
  long_event(&item, 0x41, 2);
  count_late = item_stream(&item, 6, late);

  for (int l = 0; l < 3; l++) send(&lanes[l], ND_SYNC_CONTROL, LAYOUT_IDLE, 10);
  for (long k = 0; k < count_late; k++) send(&lanes[2], ND_SYNC_DATA, late[k] | 1ULL << 61, 20 + k);
  for (long k = 0; k < count_early - (fault ? 1 : 0); k++)
    send(&lanes[1], ND_SYNC_DATA, early[k] | 1ULL << 61, 30 + k);
  nd_decoder_parse(&decoder, 1);
  *ordered = decoder.forward_streams.size == 2 && decoder.forward_streams.data[0].number == 5 &&
             decoder.forward_streams.data[1].number == 6 &&
             decoder.forward_streams.data[0].status == ND_STREAM_ENDED &&
             decoder.forward_streams.data[1].status == ND_STREAM_ENDED;
  nd_decoder_free(&decoder);
  return nd_error_count();
}

/* Chip-level scenarios through the model's interface */

static void symbol(long crossing, unsigned code, unsigned data) {
  nd_model_symbol(crossing, nd_model_make_symbol(code, data));
}

static int queue_write(unsigned *symbols, int count, unsigned address, unsigned value) {
  symbols[count++] = nd_model_make_symbol(5, CHIP << 6 | address >> 2);
  symbols[count++] = nd_model_make_symbol(0, (address & 3) << 7 | (value >> 9 & 0x7F));
  symbols[count++] = nd_model_make_symbol(0, value & 0x1FF);
  return count;
}

static int queue_read(unsigned *symbols, int count, unsigned address) {
  symbols[count++] = nd_model_make_symbol(6, CHIP << 6 | address >> 2);
  symbols[count++] = nd_model_make_symbol(0, (address & 3) << 7);
  return count;
}

/* Symbols from crossing 4 on, every 4 crossings, the queued ones first and SYNC after them */
static void send_symbols(const unsigned *symbols, int count, long until) {
  long crossing = 4;
  for (int i = 0; i < count; i++, crossing += 4) nd_model_symbol(crossing, symbols[i]);
  for (; crossing < until; crossing += 4) symbol(crossing, 4, 0);
}

static unsigned long long monitor(unsigned counter, unsigned long value, int layout) {
  return (unsigned long long)ND_BLOCK_MONITOR << 56 | (unsigned long long)(counter & 0x1F) << 51 |
         (unsigned long long)(counter >> 5) << 50 | (unsigned long long)layout << 32 | value;
}

static unsigned long long readback(unsigned source, unsigned address, unsigned data, int layout,
                                   unsigned origin) {
  return (unsigned long long)ND_BLOCK_READBACK << 56 | (unsigned long long)source << 52 |
         (unsigned long long)address << 32 | (unsigned long long)layout << 18 |
         (unsigned long long)origin << 16 | data;
}

static unsigned long long primary_state[ND_LANES], input_state[ND_INPUTS];

static void primary(int lane, unsigned sync, unsigned long long plain, long crossing) {
  nd_model_frame(lane, sync, nd_scramble(&primary_state[lane], plain), crossing);
}

static void input(int index, unsigned sync, unsigned long long plain, long crossing) {
  nd_model_chip_input_frame(0, index, sync, nd_scramble(&input_state[index], plain), crossing);
}

static void start_chip(void) {
  nd_model_init(ROWS, COLS, CHIP);
  nd_model_option("free_service_positions", 1);
  for (int l = 0; l < ND_LANES; l++) primary_state[l] = SCRAMBLER_START;
  for (int k = 0; k < ND_INPUTS; k++) input_state[k] = SCRAMBLER_START;
  nd_model_chip_input_lock(0, 0, 0, 1);
}

/*
 * A cut stream through the primary. OUTPUT_MODE sets source_field and MERGE_CONTROL enables
 * input 0 on lane 0. Input 0 receives a layout idle frame (the first frame, never used), then
 * the first four payloads A0 to A3 of a stream 0, with a control frame of an unknown block type
 * between A1 and A2, and then the whole stream 1 (B0 on). The bad frame counts INPUT_ERRORS_0
 * and stops forwarding, so the primary forwards A0 and A1, sends a cut frame for source 1,
 * and forwards stream 1. FORWARDED_0 is 2 more than stream 1's payloads and FORWARD_DISCARDS_0
 * is 2 once B0 has been taken. A STATUS read at crossing 32 shows input 0 locked, and a read of counter 32
 * (INPUT_LOCK_LOSS_2, at 0x3E) shows 0. Monitor frames of counters 0 to 32 follow.
 */
enum {
  FORWARD_CLEAN,
  FORWARD_DISCARDS_SHORT,
  FORWARDED_LONG,
  FORWARD_ALTERED,
  FORWARD_SKIPPED,
  FORWARD_ALL,
  FORWARD_ERRORS_COUNTED,
  FORWARD_STATUS_LOCK,
  FORWARD_COUNTER_32,
  FORWARD_NOTHING,
  FORWARD_PAST_ERROR,
  FORWARD_STREAM_MISSED,
  FORWARD_COUNT
};

static const char *const forward_name[FORWARD_COUNT] = {
    "none", "FORWARD_DISCARDS_0 one short", "FORWARDED_0 one too many",
    "forwarded payload altered", "payload skipped inside a forwarded stream",
    "discard where the scenario allows none", "input error counted twice",
    "STATUS without the lock of input 0", "counter 32 read as 1 with no lock loss",
    "nothing forwarded where the scenario allows no discard",
    "payload forwarded after the error frame", "whole stream discarded with counts to match"};

static long run_forward(int fault) {
  unsigned symbols[16];
  unsigned long long first[16], second[16];
  unsigned long values[ND_MONITORS_ALL] = {0};
  test_item_t item;
  long count_first, count_second, crossing;
  int count = 0;
  start_chip();
  if (fault == FORWARD_ALL || fault == FORWARD_NOTHING) nd_model_option("forward_all", 1);
  count = queue_write(symbols, count, 0x04, 0x0460);
  count = queue_write(symbols, count, 0x18, 0x0001);
  count = queue_read(symbols, count, 0x17);
  count = queue_read(symbols, count, 0x3E);
  send_symbols(symbols, count, 800);

  long_event(&item, 0x21, 8);
  count_first = item_stream(&item, 0, first);
  long_event(&item, 0x22, 3);
  count_second = item_stream(&item, 1, second);
  expect(count_first >= 4 && count_second >= 2, "the input streams must be long enough");

  input(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 40);
  input(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 42);
  crossing = 44;
  for (long k = 0; k < 4; k++) {
    if (k == 2) input(0, ND_SYNC_CONTROL, 0x66ULL << 56, crossing++);
    input(0, ND_SYNC_DATA, first[k], crossing++);
  }
  for (long k = 0; k < count_second; k++) input(0, ND_SYNC_DATA, second[k], crossing++);

  primary(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 30);
  primary(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 46);
  if (fault == FORWARD_NOTHING) {
    /* Counters as if the input had discarded everything */
    for (unsigned k = 0; k < ND_MONITORS_ALL; k++)
      primary(0, ND_SYNC_CONTROL, monitor(k, k == 24 ? (unsigned long)(4 + count_second) : 0, 1), 100 + k);
    primary(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 790);
    long errors = nd_model_finish();
    printf("forwarding with fault '%s': %ld errors, %ld checks\n", forward_name[fault], errors,
           nd_model_checks());
    return errors;
  }
  primary(0, ND_SYNC_DATA, first[0] | 1ULL << 61, 47);
  if (fault == FORWARD_SKIPPED) {
    primary(0, ND_SYNC_DATA, first[2] | 1ULL << 61, 48);
  } else {
    primary(0, ND_SYNC_DATA, (first[1] ^ (fault == FORWARD_ALTERED ? 4 : 0)) | 1ULL << 61, 48);
  }
  if (fault == FORWARD_PAST_ERROR) primary(0, ND_SYNC_DATA, first[2] | 1ULL << 61, 48);
  primary(0, ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_CUT << 56 | 1, 49);
  for (long k = 0; k < count_second && fault != FORWARD_STREAM_MISSED; k++)
    primary(0, ND_SYNC_DATA, second[k] | 1ULL << 61, 54 + k);
  primary(0, ND_SYNC_CONTROL, readback(0, 0x17, fault == FORWARD_STATUS_LOCK ? 0 : 1u << 10, 1, 0), 90);
  primary(0, ND_SYNC_CONTROL, readback(0, 0x3E, fault == FORWARD_COUNTER_32 ? 1 : 0, 1, 0), 91);

  values[21] = (unsigned long)(2 + count_second + (fault == FORWARDED_LONG));
  values[24] = fault == FORWARD_DISCARDS_SHORT ? 1 : 2;
  if (fault == FORWARD_PAST_ERROR) values[21]++, values[24]--;
  if (fault == FORWARD_STREAM_MISSED) values[21] = 2, values[24] = (unsigned long)(2 + count_second);
  values[27] = fault == FORWARD_ERRORS_COUNTED ? 2 : 1;
  for (unsigned k = 0; k < ND_MONITORS_ALL; k++) primary(0, ND_SYNC_CONTROL, monitor(k, values[k], 1), 100 + k);
  primary(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 790);

  long errors = nd_model_finish();
  printf("forwarding with fault '%s': %ld errors, %ld checks\n", forward_name[fault], errors,
         nd_model_checks());
  return errors;
}

/*
 * A readback with its origin. The primary reads its TRIG_LATENCY, and input 0 receives the
 * answer of a secondary's CHIP_INFO read (chip 3, 0x0103). The forwarded answer leaves first,
 * with origin 1 and the primary's layout bit, and the primary's own answer after it, which is
 * allowed because order holds only within one origin.
 */
enum {
  ORIGIN_CLEAN,
  ORIGIN_DATA,
  ORIGIN_LANE,
  ORIGIN_WRONG,
  ORIGIN_OWN_LANE,
  ORIGIN_COUNT
};

static const char *const origin_name[ORIGIN_COUNT] = {
    "none", "forwarded readback with other data", "forwarded readback on a lane without data",
    "readback with the origin of an input that received nothing",
    "own readback on a lane without data"};

static long run_origin(int fault) {
  unsigned symbols[16];
  int count = 0;
  int forward_lane = fault == ORIGIN_LANE ? 1 : 0;
  int own_lane = fault == ORIGIN_OWN_LANE ? 2 : 0;
  start_chip();
  count = queue_write(symbols, count, 0x04, 0x0460);
  count = queue_write(symbols, count, 0x18, 0x0001);
  count = queue_read(symbols, count, 0x01);
  send_symbols(symbols, count, 400);

  input(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 40);
  input(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 42);
  input(0, ND_SYNC_CONTROL, readback(0, 0x00, 0x0103, 1, 0), 70);

  for (int l = 0; l < 3; l++) primary(l, ND_SYNC_CONTROL, l == 0 ? LAYOUT_IDLE : IDLE, 75);
  primary(forward_lane, ND_SYNC_CONTROL,
          readback(0, 0x00, fault == ORIGIN_DATA ? 0x0104 : 0x0103, forward_lane == 0, fault == ORIGIN_WRONG ? 2 : 1),
          80);
  primary(own_lane, ND_SYNC_CONTROL, readback(0, 0x01, 500, own_lane == 0, 0), 82);
  primary(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 390);

  long errors = nd_model_finish();
  printf("readback origin with fault '%s': %ld errors, %ld checks\n", origin_name[fault], errors,
         nd_model_checks());
  return errors;
}

/*
 * DATA_PACE of 3: two events of the chip's own, one stream each, leave on lane 0 with two idle
 * frames between them. The fault sends them back to back.
 */
static long run_pace(int fault) {
  unsigned symbols[16];
  unsigned long long payloads[8];
  test_item_t item;
  long crossing = 150;
  int count = 0;
  start_chip();
  count = queue_write(symbols, count, 0x19, 3);
  for (int i = 0; i < count; i++) nd_model_symbol(4 + 4 * i, symbols[i]);
  for (long s = 4 + 4 * count; s < 400; s += 4) {
    if (s == 24 || s == 28) {
      symbol(s, 1, 0x8 << 5 | (unsigned)(s / 4 - 1));
    } else {
      symbol(s, 4, 0);
    }
  }
  primary(0, ND_SYNC_CONTROL, IDLE, 100);
  for (unsigned e = 0; e < 2; e++) {
    long total;
    memset(&item, 0, sizeof(item));
    item.mode.bcid_enable = 1;
    item.mode.l1id_enable = 1;
    item.ext_tag = (5 + e) << 2 | 3;
    item.bcid = 16 + 4 * e;
    item.l1id = e;
    total = item_stream(&item, e, payloads);
    for (long k = 0; k < total; k++) primary(0, ND_SYNC_DATA, payloads[k], crossing++);
    if (fault == 0 && e == 0) {
      primary(0, ND_SYNC_CONTROL, IDLE, crossing++);
      primary(0, ND_SYNC_CONTROL, IDLE, crossing++);
    }
  }
  primary(0, ND_SYNC_CONTROL, IDLE, 390);
  long errors = nd_model_finish();
  printf("data pace with fault %d: %ld errors, %ld checks\n", fault, errors, nd_model_checks());
  return errors;
}

/*
 * A lane move through the primary. Input 0 is enabled on lane 1, and a MERGE_CONTROL write at
 * crossing 40 moves it to lane 2 before its stream 1 arrives. Stream 0 leaves on lane 1 and is
 * seen after stream 1, which leaves on lane 2 with a shorter delay. Both lanes carry data, so
 * a readback may leave on either. Lane 1 reaches the receiver 150 crossings after its takes, so
 * its frames are reported arriving after all the others. The first fault forwards stream 0 on
 * both lanes, and the second swaps two frames of lane 1 on the way to the receiver.
 */
typedef struct {
  int lane;
  unsigned sync;
  unsigned long long line;
  long crossing;
} taken_t;

static taken_t taken[64];
static int taken_count;

static void primary_taken(int lane, unsigned sync, unsigned long long plain, long crossing) {
  taken_t *frame = &taken[taken_count++];
  frame->lane = lane;
  frame->sync = sync;
  frame->line = nd_scramble(&primary_state[lane], plain);
  frame->crossing = crossing;
  nd_model_frame(lane, sync, frame->line, crossing);
}

static long run_lane_move_chip(int fault) {
  unsigned symbols[16];
  unsigned long long first[16], second[16];
  test_item_t item;
  long count_first, count_second;
  int count = 0;
  start_chip();
  nd_model_option("lane_arrivals", 1);
  count = queue_write(symbols, count, 0x04, 0x0460);
  count = queue_write(symbols, count, 0x18, 0x0003);
  count = queue_write(symbols, count, 0x18, 0x0005);
  send_symbols(symbols, count, 400);

  long_event(&item, 0x51, 4);
  count_first = item_stream(&item, 0, first);
  long_event(&item, 0x52, 2);
  count_second = item_stream(&item, 1, second);

  input(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 30);
  input(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 32);
  for (long k = 0; k < count_first; k++) input(0, ND_SYNC_DATA, first[k], 34 + k);
  for (long k = 0; k < count_second; k++) input(0, ND_SYNC_DATA, second[k], 44 + k);

  taken_count = 0;
  for (int l = 0; l < 3; l++) primary_taken(l, ND_SYNC_CONTROL, l == 0 ? IDLE : LAYOUT_IDLE, 33);
  for (long k = 0; k < count_second; k++)
    primary_taken(2, ND_SYNC_DATA, second[k] | 1ULL << 61, 50 + k);
  if (fault == 1) {
    for (long k = 0; k < count_first; k++)
      primary_taken(2, ND_SYNC_DATA, first[k] | 1ULL << 61, 60 + k);
  }
  for (long k = 0; k < count_first; k++)
    primary_taken(1, ND_SYNC_DATA, first[k] | 1ULL << 61, 70 + k);
  for (int l = 0; l < 3; l++) primary_taken(l, ND_SYNC_CONTROL, l == 0 ? IDLE : LAYOUT_IDLE, 390);

  /* Lane 1 reaches the receiver 150 crossings late, so its frames arrive after the others */
  for (int pass = 0; pass < 2; pass++) {
    for (int f = 0; f < taken_count; f++) {
      const taken_t *frame = &taken[f];
      if ((frame->lane == 1) != pass) continue;
      if (fault == 2 && frame->lane == 1 && frame->sync == ND_SYNC_DATA && f + 1 < taken_count &&
          taken[f + 1].lane == 1 && taken[f + 1].sync == ND_SYNC_DATA) {
        nd_model_chip_lane_arrival(0, 1, taken[f + 1].sync, taken[f + 1].line, frame->crossing + 150);
        nd_model_chip_lane_arrival(0, 1, frame->sync, frame->line, frame->crossing + 150);
        f++;
        continue;
      }
      nd_model_chip_lane_arrival(0, frame->lane, frame->sync, frame->line,
                                 frame->crossing + (frame->lane == 1 ? 150 : 0));
    }
  }

  long errors = nd_model_finish();
  printf("lane move with fault %d: %ld errors, %ld checks\n", fault, errors, nd_model_checks());
  return errors;
}

/* Symbols of one register write at crossings from, +4 and +8 */
static void write_at(long from, unsigned address, unsigned value) {
  unsigned symbols[3];
  queue_write(symbols, 0, address, value);
  for (int i = 0; i < 3; i++) nd_model_symbol(from + 4 * i, symbols[i]);
}

static void sync_symbols(long from, long until) {
  for (long crossing = from; crossing < until; crossing += 4) symbol(crossing, 4, 0);
}

/*
 * A lock loss of input 0 with no frame delivered while the lock is low. The first frame after
 * the lock returns meets stale descrambler bits, here a control frame of an unknown block type.
 * It is neither used nor counted, so INPUT_ERRORS_0 stays 0 and INPUT_LOCK_LOSS_0 is 1. The
 * stream before the loss is forwarded whole and followed by a cut frame, which the lock fall
 * owes because the input cannot tell that the stream had ended. The stream after the loss is
 * forwarded once a layout idle frame has come. The first fault shows the stale frame counted,
 * and the second leaves out the cut frame.
 */
static long run_lock_regain(int fault) {
  unsigned long long first[16], second[16];
  unsigned long values[ND_MONITORS_ALL] = {0};
  test_item_t item;
  long count_first, count_second, crossing = 44;
  start_chip();
  write_at(4, 0x04, 0x0460);
  write_at(16, 0x18, 0x0001);
  sync_symbols(28, 400);
  nd_model_chip_input_lock(0, 0, 60, 0);
  nd_model_chip_input_lock(0, 0, 80, 1);

  long_event(&item, 0x23, 3);
  count_first = item_stream(&item, 0, first);
  long_event(&item, 0x24, 3);
  count_second = item_stream(&item, 1, second);

  input(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 40);
  input(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 42);
  for (long k = 0; k < count_first; k++) input(0, ND_SYNC_DATA, first[k], crossing++);
  input(0, ND_SYNC_CONTROL, 0x66ULL << 56, 82);
  input(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 84);
  crossing = 86;
  for (long k = 0; k < count_second; k++) input(0, ND_SYNC_DATA, second[k], crossing++);

  primary(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 30);
  crossing = 50;
  for (long k = 0; k < count_first; k++) primary(0, ND_SYNC_DATA, first[k] | 1ULL << 61, crossing++);
  if (fault != 2) primary(0, ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_CUT << 56 | 1, 65);
  crossing = 100;
  for (long k = 0; k < count_second; k++) primary(0, ND_SYNC_DATA, second[k] | 1ULL << 61, crossing++);
  values[21] = (unsigned long)(count_first + count_second);
  values[27] = fault == 1 ? 1 : 0;
  values[30] = 1;
  for (unsigned k = 0; k < ND_MONITORS_ALL; k++) primary(0, ND_SYNC_CONTROL, monitor(k, values[k], 1), 150 + k);
  primary(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 390);

  long errors = nd_model_finish();
  printf("lock regain with fault %d: %ld errors, %ld checks\n", fault, errors, nd_model_checks());
  return errors;
}

/*
 * A move off a held lane. Input 0 forwards stream 0 on lane 1, and its lock falls at crossing
 * 40, which owes a cut frame on lane 1. A MERGE_CONTROL write then moves it to lane 2 before
 * stream 1 arrives. Lane 1 takes nothing from its last payload of stream 0 to crossing 120,
 * where it takes the frame it offered and chooses the cut frame. Lane 2 takes stream 1 as it
 * arrives. The first fault holds stream 1 back on lane 2, which chooses idle frames until lane
 * 1 has chosen its cut frame, and the second chooses an idle frame on lane 1 before the cut.
 */
static long run_held_lane(int fault) {
  unsigned long long first[16], second[16];
  test_item_t item;
  long count_first, count_second, crossing;
  start_chip();
  write_at(4, 0x04, 0x0460);
  write_at(16, 0x18, 0x0003);
  sync_symbols(28, 48);
  write_at(48, 0x18, 0x0005);
  sync_symbols(60, 400);
  nd_model_chip_input_lock(0, 0, 40, 0);
  nd_model_chip_input_lock(0, 0, 44, 1);

  long_event(&item, 0x61, 3);
  count_first = item_stream(&item, 0, first);
  long_event(&item, 0x62, 3);
  count_second = item_stream(&item, 1, second);

  input(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 22);
  input(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 24);
  for (long k = 0; k < count_first; k++) input(0, ND_SYNC_DATA, first[k], 26 + k);
  input(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 46);
  input(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 48);
  for (long k = 0; k < count_second; k++) input(0, ND_SYNC_DATA, second[k], 64 + k);

  /* Lane 1 */
  primary(1, ND_SYNC_CONTROL, LAYOUT_IDLE, 20);
  for (long k = 0; k < count_first; k++) primary(1, ND_SYNC_DATA, first[k] | 1ULL << 61, 30 + k);
  primary(1, ND_SYNC_CONTROL, LAYOUT_IDLE, 120);
  if (fault == 2) primary(1, ND_SYNC_CONTROL, LAYOUT_IDLE, 121);
  primary(1, ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_CUT << 56 | 1, 122);

  /* Lane 2 */
  for (crossing = 20; crossing <= (fault == 1 ? 120 : 64); crossing += 4)
    primary(2, ND_SYNC_CONTROL, LAYOUT_IDLE, crossing);
  for (long k = 0; k < count_second; k++)
    primary(2, ND_SYNC_DATA, second[k] | 1ULL << 61, crossing + 2 * k);

  for (int l = 1; l < 3; l++) primary(l, ND_SYNC_CONTROL, LAYOUT_IDLE, 390);

  long errors = nd_model_finish();
  printf("held lane with fault %d: %ld errors, %ld checks\n", fault, errors, nd_model_checks());
  return errors;
}

/*
 * Input 0 is enabled, disabled while its secondary sends streams 1 to 9, and enabled again.
 * Streams 0 and 10 are forwarded, and the payloads of streams 1 to 9 are dropped without a
 * count, because the input's active enable is off at their new-stream payloads. Stream 10
 * follows stream 0 on the lane although its number is ten on, which the receiver reads as six
 * back. The fault forwards stream 5, which arrived while the input was disabled.
 */
static long run_disabled_gap(int fault) {
  unsigned long long payloads[16][16];
  unsigned long values[ND_MONITORS_ALL] = {0};
  long counts[16], crossing = 26;
  test_item_t item;
  start_chip();
  write_at(4, 0x04, 0x0460);
  write_at(16, 0x18, 0x0001);
  write_at(28, 0x18, 0x0000);
  write_at(120, 0x18, 0x0001);
  sync_symbols(40, 120);
  sync_symbols(132, 400);

  input(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 22);
  input(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 24);
  for (unsigned n = 0; n <= 10; n++) {
    long_event(&item, 0x40 + n, 2);
    counts[n] = item_stream(&item, n, payloads[n]);
    if (n == 1) crossing = 40;
    if (n == 10) crossing = 140;
    for (long k = 0; k < counts[n]; k++) input(0, ND_SYNC_DATA, payloads[n][k], crossing++);
  }

  primary(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 20);
  crossing = 30;
  for (long k = 0; k < counts[0]; k++) primary(0, ND_SYNC_DATA, payloads[0][k] | 1ULL << 61, crossing++);
  values[21] += (unsigned long)counts[0];
  if (fault) {
    crossing = 100;
    for (long k = 0; k < counts[5]; k++) primary(0, ND_SYNC_DATA, payloads[5][k] | 1ULL << 61, crossing++);
    values[21] += (unsigned long)counts[5];
  }
  crossing = 160;
  for (long k = 0; k < counts[10]; k++) primary(0, ND_SYNC_DATA, payloads[10][k] | 1ULL << 61, crossing++);
  values[21] += (unsigned long)counts[10];
  for (unsigned k = 0; k < ND_MONITORS_ALL; k++) primary(0, ND_SYNC_CONTROL, monitor(k, values[k], 1), 200 + k);
  primary(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 390);

  long errors = nd_model_finish();
  printf("disabled gap with fault %d: %ld errors, %ld checks\n", fault, errors, nd_model_checks());
  return errors;
}

/*
 * A reset of the primary at crossing 60, in the crossing in which lane 0 took an idle frame with
 * the source field layout. That frame belongs to the period before the reset, when source_field
 * was on. After the reset the idle frames state layout 0, and the fault states layout 1 there.
 */
static long run_reset_idle(int fault) {
  start_chip();
  write_at(4, 0x04, 0x0460);
  sync_symbols(16, 60);
  primary(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 30);
  primary(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 60);
  nd_model_reset(60);
  nd_model_reset_release(64);
  primary_state[0] = SCRAMBLER_START;
  sync_symbols(64, 200);
  primary(0, ND_SYNC_CONTROL, IDLE, 68);
  primary(0, ND_SYNC_CONTROL, fault ? LAYOUT_IDLE : IDLE, 70);
  primary(0, ND_SYNC_CONTROL, IDLE, 190);

  long errors = nd_model_finish();
  printf("reset idle with fault %d: %ld errors, %ld checks\n", fault, errors, nd_model_checks());
  return errors;
}

/*
 * Two chips in one run. Chip 0 (ID 2) is the primary and chip 1 (ID 3) feeds its input 0 with
 * two crossings of delay. Both take the shared command stream: each gets source_field, the
 * primary gets input 0 enabled on lane 0, both see one trigger, and a read of CHIP_INFO goes
 * to chip 3 only. Each chip's own lane is checked by its own instance, and the link check
 * compares what input 0 received with chip 1's lane 0.
 */
enum { TWO_CLEAN, TWO_SECONDARY_DATA, TWO_LINK, TWO_WRONG_CHIP, TWO_COUNT };

static const char *const two_name[TWO_COUNT] = {
    "none", "secondary answers with a wrong CHIP_INFO", "link alters a data payload",
    "secondary answers a read addressed to the primary"};

static void chip_write(long crossing, unsigned chip_id, unsigned address, unsigned value) {
  unsigned symbols[3] = {nd_model_make_symbol(5, chip_id << 6 | address >> 2),
                         nd_model_make_symbol(0, (address & 3) << 7 | (value >> 9 & 0x7F)),
                         nd_model_make_symbol(0, value & 0x1FF)};
  for (int chip = 0; chip < 2; chip++) {
    for (int i = 0; i < 3; i++) nd_model_chip_symbol(chip, crossing + 4 * i, symbols[i]);
  }
}

static long run_two_chips(int fault) {
  unsigned long long secondary_state = SCRAMBLER_START;
  unsigned long long own[8], forwarded[8];
  test_item_t item;
  long own_count, forwarded_count, crossing;
  unsigned read_chip = fault == TWO_WRONG_CHIP ? 2 : 3;

  start_chip();
  nd_model_chip_init(1, ROWS, COLS, 3);
  nd_model_chip_option(1, "free_service_positions", 1);
  nd_model_option("input_chip_0", 1);

  chip_write(4, 3, 0x04, 0x0460);
  chip_write(16, 2, 0x04, 0x0460);
  chip_write(28, 2, 0x18, 0x0001);
  for (int chip = 0; chip < 2; chip++) {
    nd_model_chip_symbol(chip, 40, nd_model_make_symbol(1, 0x8 << 5 | 10));
    nd_model_chip_symbol(chip, 44, nd_model_make_symbol(6, read_chip << 6));
    nd_model_chip_symbol(chip, 48, nd_model_make_symbol(0, 0));
    for (long s = 52; s < 400; s += 4) nd_model_chip_symbol(chip, s, nd_model_make_symbol(4, 0));
  }

  /* The same empty event from each chip, BCID counted from the first strobe at crossing 4 */
  memset(&item, 0, sizeof(item));
  item.mode.bcid_enable = 1;
  item.mode.l1id_enable = 1;
  item.mode.source_field = 1;
  item.ext_tag = 10 << 2 | 3;
  item.bcid = 36 - 4;
  own_count = item_stream(&item, 0, own);
  forwarded_count = item_stream(&item, 0, forwarded);

  /* Chip 1's lane 0, and the same line bits into chip 0's input 0 two crossings later */
  {
    unsigned long long frames[16];
    unsigned syncs[16];
    long crossings[16];
    int count = 0;
    frames[count] = IDLE, syncs[count] = ND_SYNC_CONTROL, crossings[count++] = 30;
    frames[count] = LAYOUT_IDLE, syncs[count] = ND_SYNC_CONTROL, crossings[count++] = 50;
    for (long k = 0; k < forwarded_count; k++)
      frames[count] = forwarded[k], syncs[count] = ND_SYNC_DATA, crossings[count++] = 52 + k;
    frames[count] = readback(0, 0x00, fault == TWO_SECONDARY_DATA ? 0x0102 : 0x0103, 1, 0);
    syncs[count] = ND_SYNC_CONTROL, crossings[count++] = 100;
    frames[count] = LAYOUT_IDLE, syncs[count] = ND_SYNC_CONTROL, crossings[count++] = 390;
    for (int f = 0; f < count; f++) {
      unsigned long long line = nd_scramble(&secondary_state, frames[f]);
      unsigned long long delivered = line;
      nd_model_chip_frame(1, 0, syncs[f], line, crossings[f]);
      if (fault == TWO_LINK && syncs[f] == ND_SYNC_DATA) delivered ^= 1ULL << 5;
      nd_model_chip_input_frame(0, 0, syncs[f], delivered, crossings[f] + 2);
    }
  }

  /* Chip 0's lane 0: chip 1's stream, which comes before the chip's own, then its own stream
     and chip 1's answer */
  crossing = 60;
  primary(0, ND_SYNC_CONTROL, IDLE, 30);
  primary(0, ND_SYNC_CONTROL, LAYOUT_IDLE, crossing++);
  for (long k = 0; k < forwarded_count; k++)
    primary(0, ND_SYNC_DATA, forwarded[k] | 1ULL << 61, crossing++);
  for (long k = 0; k < own_count; k++) primary(0, ND_SYNC_DATA, own[k], crossing++);
  primary(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 105);
  if (fault == TWO_WRONG_CHIP) {
    primary(0, ND_SYNC_CONTROL, readback(0, 0x00, 0x0102, 1, 0), 110);
  } else {
    primary(0, ND_SYNC_CONTROL, readback(0, 0x00, 0x0103, 1, 1), 110);
  }
  primary(0, ND_SYNC_CONTROL, LAYOUT_IDLE, 395);

  long errors = nd_model_finish_all();
  printf("two chips with fault '%s': %ld errors, %ld checks\n", two_name[fault], errors,
         nd_model_checks());
  return errors;
}

int main(void) {
  long cut, events, own, forwarded, ordered;

  test_layout_example();

  expect(run_cut_stream(1, &cut, &events) == 0, "a cut stream closed by its cut frame must pass");
  expect(cut == 1 && events == 1, "the cut stream must count as cut, and only the whole one's event");
  expect(run_cut_stream(0, &cut, &events) > 0, "a stream with no cut frame before the next must be reported");

  {
    long cut_runs, whole;
    expect(run_cut_anywhere(&cut_runs, &whole) == 0,
           "a stream cut after any payload, inside a row or column field too, must pass");
    expect(cut_runs > 16 && whole == 16,
           "each cut run must close one stream as cut, and each whole stream give both events");
  }

  expect(run_interleaved(0, &own, &forwarded) == 0, "two sources interleaved with own data must pass");
  expect(own == 1 && forwarded == 2, "each source's event must come out of the interleaved lane");
  expect(run_interleaved(1, &own, &forwarded) > 0 || forwarded != 2,
         "a payload with the wrong source must not give both sources' events whole");

  expect(run_lane_move(0, &ordered) == 0, "a lane move with the later stream seen first must pass");
  expect(ordered == 1, "the moved streams must close at their end items, in stream number order");
  expect(run_lane_move(1, &ordered) > 0, "a stream with neither end item nor cut frame must be reported");

  expect(run_forward(FORWARD_CLEAN) == 0, "a cut forwarded stream with exact counters must pass");
  for (int fault = 1; fault < FORWARD_COUNT; fault++) {
    char what[96];
    snprintf(what, sizeof(what), "forwarding fault '%s' must be reported", forward_name[fault]);
    expect(run_forward(fault) > 0, what);
  }

  expect(run_origin(ORIGIN_CLEAN) == 0, "readbacks of two origins in either order must pass");
  for (int fault = 1; fault < ORIGIN_COUNT; fault++) {
    char what[96];
    snprintf(what, sizeof(what), "readback origin fault '%s' must be reported", origin_name[fault]);
    expect(run_origin(fault) > 0, what);
  }

  expect(run_pace(0) == 0, "own data frames three frames apart with DATA_PACE 3 must pass");
  expect(run_pace(1) > 0, "own data frames back to back with DATA_PACE 3 must be reported");

  expect(run_lane_move_chip(0) == 0, "a lane move seen out of order across lanes must pass");
  expect(run_lane_move_chip(1) > 0, "a stream forwarded on two lanes must be reported");
  expect(run_lane_move_chip(2) > 0, "frames of one lane arriving out of take order must be reported");

  expect(run_lock_regain(0) == 0, "a stale first frame after a lock loss, not counted, must pass");
  expect(run_lock_regain(1) > 0, "a stale first frame after a lock loss counted must be reported");
  expect(run_lock_regain(2) > 0, "a lock loss after a forwarded stream with no cut frame must be reported");

  expect(run_held_lane(0) == 0, "a move off a held lane that owes a cut frame must pass");
  expect(run_held_lane(1) > 0,
         "a new lane that waits for the cut frame owed on the old lane must be reported");
  expect(run_held_lane(2) > 0,
         "a lane that chooses an idle frame while it owes a cut frame must be reported");

  expect(run_disabled_gap(0) == 0, "streams forwarded around a gap of nine must pass");
  expect(run_disabled_gap(1) > 0, "a stream forwarded while the input was disabled must be reported");

  expect(run_reset_idle(0) == 0, "a layout idle frame taken in the crossing of a reset must pass");
  expect(run_reset_idle(1) > 0, "a layout idle frame after a reset must be reported");

  expect(run_two_chips(TWO_CLEAN) == 0, "a primary and a secondary in one run must pass");
  for (int fault = 1; fault < TWO_COUNT; fault++) {
    char what[96];
    snprintf(what, sizeof(what), "two-chip fault '%s' must be reported", two_name[fault]);
    expect(run_two_chips(fault) > 0, what);
  }

  if (failures == 0) {
    printf("TEST PASSED\n");
    return 0;
  }
  printf("TEST FAILED\n");
  return 1;
}
