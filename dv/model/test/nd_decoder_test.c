/* Unit tests of the scrambler, symbol check field and stream decoder */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../nd_model_priv.h"
#include "nd_test_encoder.h"

static long failures;

#define EXPECT(condition, ...)          \
  do {                                  \
    nd_check();                         \
    if (!(condition)) {                 \
      failures++;                       \
      if (failures <= 20) {             \
        printf("FAIL %s:%d: ", __FILE__, __LINE__); \
        printf(__VA_ARGS__);            \
        printf("\n");                   \
      }                                 \
    }                                   \
  } while (0)

/* Small generator so that runs repeat on every host */
static uint64_t random_state = 0x9E3779B97F4A7C15ULL;

static uint64_t next_random(void) {
  random_state ^= random_state << 13;
  random_state ^= random_state >> 7;
  random_state ^= random_state << 17;
  return random_state;
}

static unsigned random_below(unsigned limit) { return (unsigned)(next_random() % limit); }

/* Bit-serial scrambler, one flop per array element */

static unsigned long long serial_scramble(unsigned char flops[58], unsigned long long payload) {
  unsigned long long result = 0;
  for (int i = 0; i < 64; i++) {
    unsigned bit = (unsigned)((payload >> i) & 1) ^ flops[38] ^ flops[57];
    result |= (unsigned long long)bit << i;
    memmove(&flops[1], &flops[0], 57);
    flops[0] = (unsigned char)bit;
  }
  return result;
}

static void test_scrambler(void) {
  unsigned char flops[58];
  unsigned long long state = (1ULL << 58) - 1;
  unsigned long long back = (1ULL << 58) - 1;
  unsigned long long late = 0x123456789ULL;
  memset(flops, 1, sizeof(flops));
  for (int i = 0; i < 2000; i++) {
    unsigned long long payload = i % 7 == 0 ? 0 : next_random();
    unsigned long long expected = serial_scramble(flops, payload);
    unsigned long long line = nd_scramble(&state, payload);
    unsigned long long plain = nd_descramble(&back, line);
    unsigned long long late_plain = nd_descramble(&late, line);
    EXPECT(line == expected, "scrambler word %d: 0x%016llx, serial form 0x%016llx", i, line,
           expected);
    EXPECT(plain == payload, "round trip word %d: 0x%016llx back as 0x%016llx", i, payload, plain);
    /* A descrambler with a wrong start locks after 58 bits */
    if (i > 0) {
      EXPECT(late_plain == payload, "self-synchronization word %d", i);
    }
  }
}

/* Check field: the symbol as a polynomial is a multiple of x^4 + x + 1 */

static void test_symbol_check(void) {
  for (unsigned bits = 0; bits < 4096; bits++) {
    unsigned symbol = (bits << 4) | nd_symbol_crc(bits);
    unsigned remainder = symbol;
    for (int i = 15; i >= 4; i--) {
      if (remainder & (1u << i)) remainder ^= 0x13u << (i - 4);
    }
    EXPECT(remainder == 0, "symbol 0x%04x leaves remainder 0x%x", symbol, remainder);
  }
}

/* Worked example of the specification */

static void test_worked_example(void) {
  nd_decoder_t decoder;
  unsigned long long state = (1ULL << 58) - 1;
  nd_item_t *event;
  long errors = nd_error_count();
  nd_decoder_init(&decoder);
  nd_decoder_frame(&decoder, 0, ND_SYNC_DATA, nd_scramble(&state, 0x800E4C1230760814ULL), 10);
  nd_decoder_frame(&decoder, 0, ND_SYNC_DATA, nd_scramble(&state, 0x2300000000000000ULL), 11);
  nd_decoder_parse(&decoder, 1);
  EXPECT(nd_error_count() == errors, "worked example reported decode errors");
  EXPECT(decoder.items.size == 1, "worked example gave %ld items", decoder.items.size);
  if (decoder.items.size != 1) return;
  event = &decoder.items.data[0];
  EXPECT(event->kind == ND_ITEM_EVENT, "worked example item is not an event");
  EXPECT(event->ext_tag == 0x13, "extended tag 0x%02x", event->ext_tag);
  EXPECT(event->flags == 0, "flags %u", event->flags);
  EXPECT(event->bcid == 0x123, "BCID 0x%03x", event->bcid);
  EXPECT(event->l1id == 7, "L1ID %u", event->l1id);
  EXPECT(event->hits.size == 1, "%ld hits", event->hits.size);
  if (event->hits.size == 1) {
    nd_hit_t hit = event->hits.data[0];
    EXPECT(hit.row == 5 && hit.col == 10 && hit.tot == 3, "hit row %d col %d ToT %d", hit.row,
           hit.col, hit.tot);
  }
  EXPECT(event->mode.lanes == 0 && event->mode.raw_map == 0 && event->mode.tot_off == 0 &&
             event->mode.prefix_table == 0 && event->mode.bcid_enable && event->mode.l1id_enable,
         "stream header fields");
  EXPECT(event->last_crossing == 11, "last crossing %ld", event->last_crossing);
  nd_decoder_free(&decoder);

  /* The encoder of this test builds the same two payloads */
  {
    test_item_t item;
    unsigned long long payloads[4];
    long count;
    memset(&item, 0, sizeof(item));
    item.mode.bcid_enable = 1;
    item.mode.l1id_enable = 1;
    item.ext_tag = 0x13;
    item.bcid = 0x123;
    item.l1id = 7;
    item.record_count = 1;
    item.records[0].column = 1;
    item.records[0].quarter_row = 1;
    item.records[0].half = 0;
    item.records[0].map = 1u << 6;
    item.records[0].tot[6] = 3;
    count = stream_payloads(&item.mode, 0, &item, 1, payloads);
    EXPECT(count == 2 && payloads[0] == 0x800E4C1230760814ULL &&
               payloads[1] == 0x2300000000000000ULL,
           "test encoder gives %ld payloads 0x%016llx 0x%016llx", count, payloads[0], payloads[1]);
  }
}

/*
 * Worked example with fine fields, bit by bit from the data format: the event of the example
 * above at W = 2, with a second hit at row 5 column 11 (pixel (1, 3), ToT 2). Both leading
 * edges are in the second crossing of the window. Pixel (1, 2) has fine_enable and rose in
 * window cycle 6, pixel (1, 3) has none.
 */
static void test_fine_example(void) {
  static const char *const fields[] = {
      "1",                                         /* new-stream bit */
      "0000",                                      /* stream number */
      "11 0 0 000 1 1 00 1",                       /* extended stream header */
      "1",                                         /* event */
      "0010011 00 000100100011 00000111",          /* extended tag, flags, BCID, L1ID */
      "011 000001",                                /* column 1 */
      "0000001 0",                                 /* row 1, half 0 */
      "10 0 0 11",                                 /* root 10, top half 01, row 1 01, pair 11 */
      "0011 0010",                                 /* ToT 3 and 2 */
      "01",                                        /* crossing 1 of the window */
      "1 0110 0",                                  /* (1, 2) value 6, (1, 3) none */
      "000",                                       /* end of event */
      "00"};                                       /* end of stream */
  unsigned long long payloads[2] = {0, 0};
  unsigned long long state = (1ULL << 58) - 1;
  int position = 0;
  long errors = nd_error_count();
  nd_decoder_t decoder;

  /* The second payload starts with its new-stream bit, 0 */
  for (unsigned f = 0; f < sizeof(fields) / sizeof(fields[0]); f++) {
    for (const char *bit = fields[f]; *bit; bit++) {
      if (*bit == ' ') continue;
      if (position == 64) position++;
      if (*bit == '1') payloads[position / 64] |= 1ULL << (63 - position % 64);
      position++;
    }
  }
  EXPECT(position == 92, "fine example fills %d payload bits", position);
  EXPECT(payloads[0] == 0x860CC982460EC102ULL && payloads[1] == 0x4664D80000000000ULL,
         "fine example payloads 0x%016llx 0x%016llx", payloads[0], payloads[1]);

  nd_decoder_init(&decoder);
  nd_decoder_frame(&decoder, 0, ND_SYNC_DATA, nd_scramble(&state, payloads[0]), 20);
  nd_decoder_frame(&decoder, 0, ND_SYNC_DATA, nd_scramble(&state, payloads[1]), 21);
  nd_decoder_parse(&decoder, 1);
  EXPECT(nd_error_count() == errors, "fine example reported decode errors");
  EXPECT(decoder.items.size == 1, "fine example gave %ld items", decoder.items.size);
  if (decoder.items.size == 1) {
    const nd_item_t *event = &decoder.items.data[0];
    EXPECT(event->mode.fine_time == 1 && event->mode.lanes == 0 && event->mode.bcid_enable &&
               event->mode.l1id_enable && !event->mode.raw_map && !event->mode.tot_off,
           "fine example stream header fields");
    EXPECT(event->ext_tag == 0x13 && event->bcid == 0x123 && event->l1id == 7,
           "fine example event header");
    EXPECT(event->hits.size == 2 && event->fine_bits == 8, "fine example: %ld hits, %ld fine bits",
           event->hits.size, event->fine_bits);
    if (event->hits.size == 2) {
      const nd_hit_t *first = &event->hits.data[0], *second = &event->hits.data[1];
      EXPECT(first->row == 5 && first->col == 10 && first->tot == 3 && first->offset == 1 &&
                 first->fine == 6,
             "fine example first hit row %d col %d ToT %d crossing %d value %d", first->row,
             first->col, first->tot, first->offset, first->fine);
      EXPECT(second->row == 5 && second->col == 11 && second->tot == 2 && second->offset == 1 &&
                 second->fine == -1,
             "fine example second hit row %d col %d ToT %d crossing %d value %d", second->row,
             second->col, second->tot, second->offset, second->fine);
    }
  }
  nd_decoder_free(&decoder);

  /* The encoder of this test builds the same payloads */
  {
    test_item_t item;
    unsigned long long encoded[4];
    long count;
    memset(&item, 0, sizeof(item));
    item.mode.bcid_enable = 1;
    item.mode.l1id_enable = 1;
    item.mode.fine_time = 1;
    item.ext_tag = 0x13;
    item.bcid = 0x123;
    item.l1id = 7;
    item.record_count = 1;
    item.records[0].column = 1;
    item.records[0].quarter_row = 1;
    item.records[0].map = 3u << 6;
    item.records[0].tot[6] = 3;
    item.records[0].tot[7] = 2;
    item.records[0].offset = 1;
    item.records[0].fine_sent = 1u << 6;
    item.records[0].fine[6] = 6;
    count = stream_payloads(&item.mode, 0, &item, 1, encoded);
    EXPECT(count == 2 && encoded[0] == payloads[0] && encoded[1] == payloads[1],
           "test encoder gives %ld payloads 0x%016llx 0x%016llx for the fine example", count,
           encoded[0], encoded[1]);
  }
}

/* Random events through the encoder, lanes and decoder */

static int compare_hits(const void *a, const void *b) {
  const nd_hit_t *x = a, *y = b;
  if (x->row != y->row) return x->row - y->row;
  if (x->col != y->col) return x->col - y->col;
  if (x->tot != y->tot) return x->tot - y->tot;
  if (x->offset != y->offset) return x->offset - y->offset;
  return x->fine - y->fine;
}

static void random_event(test_item_t *item, const nd_mode_t *mode) {
  int column = (int)random_below(3);
  memset(item, 0, sizeof(*item));
  item->mode = *mode;
  item->ext_tag = random_below(128);
  item->flags = random_below(2) << 1;
  item->bcid = random_below(4096);
  item->l1id = random_below(256);
  item->record_count = (int)random_below(random_below(4) == 0 ? 1 : 40);
  for (int r = 0; r < item->record_count; r++) {
    record_t *record = &item->records[r];
    int step = (int)random_below(8);
    if (r == 0 || step >= 5) {
      column += r == 0 ? 0 : (step == 7 ? 1 + (int)random_below(5) : 1);
      if (column > 49) column = 49;
      record->quarter_row = (int)random_below(96);
    } else {
      int previous = item->records[r - 1].quarter_row;
      record->quarter_row = step < 2 ? previous : step < 4 ? previous + 1 : previous + 1 + (int)random_below(20);
      if (record->quarter_row > 95) record->quarter_row = previous;
    }
    record->column = column;
    record->half = (int)random_below(2);
    do {
      record->map = (unsigned)next_random() & (unsigned)next_random() & 0xFFFF;
    } while (record->map == 0);
    for (int pixel = 0; pixel < 16; pixel++) record->tot[pixel] = 1 + random_below(15);
    if (mode->fine_time) {
      record->offset = random_below(4);
      record->fine_sent = record->map & (unsigned)next_random();
      for (int pixel = 0; pixel < 16; pixel++) record->fine[pixel] = random_below(12);
    }
  }
  if (random_below(5) == 0) {
    int after = item->record_count ? (int)random_below((unsigned)item->record_count + 1) : 0;
    int last = after > 0 ? item->records[after - 1].column : 0;
    int next = after < item->record_count ? item->records[after].column : 49;
    if (last <= next && (after == item->record_count || next > last)) {
      int timeout_column = after < item->record_count ? next - 1 : last + (int)random_below(2);
      if (timeout_column >= last && timeout_column >= 0 && timeout_column <= 49 &&
          (after == 0 || timeout_column >= last)) {
        item->timeout_column[0] = timeout_column;
        item->timeout_after[0] = after;
        item->timeout_count = 1;
      }
    }
  }
}

static void check_item(const test_item_t *sent, const nd_item_t *seen, long index) {
  if (sent->is_marker) {
    EXPECT(seen->kind == ND_ITEM_MARKER && seen->first_l1id == sent->first_l1id &&
               seen->count == sent->count,
           "item %ld: marker %u/%u seen as kind %d %u/%u", index, sent->first_l1id, sent->count,
           seen->kind, seen->first_l1id, seen->count);
    return;
  }
  EXPECT(seen->kind == ND_ITEM_EVENT, "item %ld: event seen as kind %d", index, seen->kind);
  EXPECT(seen->ext_tag == sent->ext_tag && seen->flags == sent->flags, "item %ld: header", index);
  EXPECT(!sent->mode.bcid_enable || seen->bcid == sent->bcid, "item %ld: BCID", index);
  EXPECT(!sent->mode.l1id_enable || seen->l1id == sent->l1id, "item %ld: L1ID", index);
  EXPECT(memcmp(&seen->mode, &sent->mode, sizeof(nd_mode_t)) == 0, "item %ld: modes", index);
  EXPECT(seen->timeouts.size == sent->timeout_count &&
             (sent->timeout_count == 0 || seen->timeouts.data[0] == sent->timeout_column[0]),
         "item %ld: timeout tokens", index);
  {
    nd_hit_t expected[1024];
    long count = 0;
    for (int r = 0; r < sent->record_count; r++) {
      const record_t *record = &sent->records[r];
      for (int pixel = 0; pixel < 16; pixel++) {
        if (!(record->map & (1u << pixel))) continue;
        expected[count].row = record->quarter_row * 4 + pixel / 4;
        expected[count].col = record->column * 8 + record->half * 4 + pixel % 4;
        expected[count].tot = sent->mode.tot_off ? -1 : (int)record->tot[pixel];
        expected[count].offset = sent->mode.fine_time ? (int)record->offset : -1;
        expected[count].fine =
            sent->mode.fine_time && ((record->fine_sent >> pixel) & 1u) ? (int)record->fine[pixel] : -1;
        count++;
      }
    }
    EXPECT(seen->hits.size == count, "item %ld: %ld hits, sent %ld", index, seen->hits.size, count);
    if (seen->hits.size == count) {
      nd_hit_t *got = malloc((size_t)(count + 1) * sizeof(nd_hit_t));
      if (count > 0) memcpy(got, seen->hits.data, (size_t)count * sizeof(nd_hit_t));
      qsort(got, (size_t)count, sizeof(nd_hit_t), compare_hits);
      qsort(expected, (size_t)count, sizeof(nd_hit_t), compare_hits);
      EXPECT(memcmp(got, expected, (size_t)count * sizeof(nd_hit_t)) == 0, "item %ld: hit lists",
             index);
      free(got);
    }
  }
}

static void test_random_streams(void) {
  static test_item_t items[4096];
  static unsigned long long payloads[1 << 16];
  long item_count = 0, errors = nd_error_count();
  nd_decoder_t decoder;
  unsigned long long scrambler[ND_LANES];
  unsigned number = 0;
  long crossing = 0;
  ND_VEC(unsigned long long) pending[ND_LANES] = {{0}};
  long pending_next[ND_LANES] = {0};

  nd_decoder_init(&decoder);
  for (int lane = 0; lane < ND_LANES; lane++) scrambler[lane] = (1ULL << 58) - 1;

  /* Every mode combination, each with a stream or two of random items. The lane code 3 of
     OUTPUT_MODE is sent as 2, since 3 marks the extended header. */
  for (unsigned combination = 0; combination < 3 * 2 * 2 * 2 * 8 * 2 * 2; combination++) {
    nd_mode_t mode;
    unsigned c = combination;
    mode.lanes = c % 3, c /= 3;
    mode.fine_time = c % 2, c /= 2;
    mode.raw_map = c % 2, c /= 2;
    mode.tot_off = c % 2, c /= 2;
    mode.prefix_table = c % 8, c /= 8;
    mode.bcid_enable = c % 2, c /= 2;
    mode.l1id_enable = c % 2;
    for (int stream = 0; stream < 2; stream++) {
      int count = (int)random_below(6);
      long payload_count;
      unsigned lanes = nd_mode_lane_count(mode.lanes);
      for (int i = 0; i < count; i++) {
        test_item_t *item = &items[item_count + i];
        if (random_below(6) == 0) {
          memset(item, 0, sizeof(*item));
          item->is_marker = 1;
          item->mode = mode;
          item->first_l1id = random_below(256);
          item->count = 1 + random_below(65535);
        } else {
          random_event(item, &mode);
        }
      }
      payload_count = stream_payloads(&mode, number, &items[item_count], count, payloads);
      item_count += count;
      number = (number + 1) & 0xF;
      for (long k = 0; k < payload_count; k++) ND_PUSH(pending[k % lanes], payloads[k]);

      /* Lanes pull at random, with idle and service frames between */
      for (;;) {
        int busy = 0;
        for (int lane = 0; lane < ND_LANES; lane++) {
          if (pending_next[lane] < pending[lane].size) busy = 1;
        }
        if (!busy) break;
        crossing++;
        for (int lane = 0; lane < ND_LANES; lane++) {
          unsigned choice = random_below(4);
          if (choice == 0) continue;
          if (choice == 1) {
            unsigned long long monitor = (unsigned long long)ND_BLOCK_MONITOR << 56 | 5ULL << 51 | 77;
            nd_decoder_frame(&decoder, lane, ND_SYNC_CONTROL, nd_scramble(&scrambler[lane], monitor),
                             crossing);
          } else if (pending_next[lane] < pending[lane].size) {
            nd_decoder_frame(&decoder, lane, ND_SYNC_DATA,
                             nd_scramble(&scrambler[lane], pending[lane].data[pending_next[lane]++]),
                             crossing);
          } else {
            nd_decoder_frame(&decoder, lane, ND_SYNC_CONTROL,
                             nd_scramble(&scrambler[lane], (unsigned long long)ND_BLOCK_IDLE << 56),
                             crossing);
          }
        }
      }
    }
  }
  nd_decoder_parse(&decoder, 1);
  EXPECT(nd_error_count() == errors, "random streams gave %ld decode errors",
         nd_error_count() - errors);
  EXPECT(decoder.items.size == item_count, "%ld items decoded, %ld sent", decoder.items.size,
         item_count);
  for (long i = 0; i < item_count && i < decoder.items.size; i++) {
    check_item(&items[i], &decoder.items.data[i], i);
  }
  EXPECT(decoder.services.size > 0, "no service frames kept");
  printf("random streams: %ld items in %ld streams\n", item_count, decoder.streams);
  for (int lane = 0; lane < ND_LANES; lane++) ND_FREE(pending[lane]);
  nd_decoder_free(&decoder);
}

/* Broken input must be reported, never decoded silently */

static void test_faults(void) {
  nd_decoder_t decoder;
  unsigned long long state = (1ULL << 58) - 1;
  long errors = nd_error_count();
  nd_decoder_init(&decoder);
  /* Worked example with one ToT bit flipped in the second payload's end-of-stream padding */
  nd_decoder_frame(&decoder, 0, ND_SYNC_DATA, nd_scramble(&state, 0x800E4C1230760814ULL), 1);
  nd_decoder_frame(&decoder, 0, ND_SYNC_DATA, nd_scramble(&state, 0x2300000000000001ULL), 2);
  nd_decoder_parse(&decoder, 1);
  EXPECT(nd_error_count() > errors, "nonzero padding was not reported");
  errors = nd_error_count();
  /* Cut stream */
  nd_decoder_frame(&decoder, 0, ND_SYNC_DATA, nd_scramble(&state, 0x880E4C1230760814ULL), 3);
  nd_decoder_parse(&decoder, 1);
  EXPECT(nd_error_count() > errors, "cut stream was not reported");
  errors = nd_error_count();
  nd_decoder_frame(&decoder, 1, 3, 0, 4);
  EXPECT(nd_error_count() > errors, "bad sync header was not reported");
  nd_decoder_free(&decoder);

  /* Longer tokens than needed: column 0 and row 3 after row 3 in one event, column 5 after 4
     and row 8 after row 7 in the next */
  for (int variant = 0; variant < 2; variant++) {
    test_item_t item;
    unsigned long long payloads[8];
    long count;
    memset(&item, 0, sizeof(item));
    item.mode.l1id_enable = 1;
    item.ext_tag = 0x21;
    item.record_count = 2;
    item.records[0].column = variant ? 4 : 0;
    item.records[0].quarter_row = variant ? 7 : 3;
    item.records[0].map = 1u;
    item.records[0].tot[0] = 5;
    item.records[1] = item.records[0];
    item.records[1].half = 1;
    if (variant) {
      item.record_count = 3;
      item.records[1].quarter_row = 8;
      item.records[2] = item.records[1];
      item.records[2].column = 5;
    }
    state = (1ULL << 58) - 1;
    nd_decoder_init(&decoder);
    long_tokens = 1;
    count = stream_payloads(&item.mode, 0, &item, 1, payloads);
    long_tokens = 0;
    for (long i = 0; i < count; i++)
      nd_decoder_frame(&decoder, 0, ND_SYNC_DATA, nd_scramble(&state, payloads[i]), 10 + i);
    errors = nd_error_count();
    nd_decoder_parse(&decoder, 1);
    EXPECT(nd_error_count() == errors + 2,
           "%ld reports of long tokens, expected 2 (variant %d)", nd_error_count() - errors,
           variant);
    EXPECT(decoder.items.size == 1 && decoder.items.data[0].hits.size == item.record_count,
           "event with long tokens not decoded in full (variant %d)", variant);
    nd_decoder_free(&decoder);
  }

  /* Fine example with the header's fine_time bit cleared, and with a value of 13 */
  for (int variant = 0; variant < 2; variant++) {
    test_item_t item;
    unsigned long long payloads[4];
    long count;
    memset(&item, 0, sizeof(item));
    item.mode.fine_time = 1;
    item.ext_tag = 0x13;
    item.record_count = 1;
    item.records[0].column = 1;
    item.records[0].quarter_row = 1;
    item.records[0].map = 3u << 6;
    item.records[0].tot[6] = 3;
    item.records[0].tot[7] = 2;
    item.records[0].fine_sent = 1u << 6;
    item.records[0].fine[6] = variant ? 13 : 6;
    count = stream_payloads(&item.mode, 0, &item, 1, payloads);
    if (variant == 0) payloads[0] &= ~(1ULL << (63 - 16));
    state = (1ULL << 58) - 1;
    nd_decoder_init(&decoder);
    for (long i = 0; i < count; i++)
      nd_decoder_frame(&decoder, 0, ND_SYNC_DATA, nd_scramble(&state, payloads[i]), 10 + i);
    errors = nd_error_count();
    nd_decoder_parse(&decoder, 1);
    if (variant == 0) {
      EXPECT(nd_error_count() > errors, "extended header with fine_time 0 was not reported");
    } else {
      EXPECT(nd_error_count() == errors + 1, "%ld reports of a fine value of 13, expected 1",
             nd_error_count() - errors);
      EXPECT(decoder.items.size == 1 && decoder.items.data[0].hits.size == 2,
             "event with a fine value of 13 not decoded in full");
    }
    nd_decoder_free(&decoder);
  }
}

int main(void) {
  long expected_errors;
  test_scrambler();
  test_symbol_check();
  test_worked_example();
  test_fine_example();
  test_random_streams();
  expected_errors = nd_error_count();
  test_faults();
  printf("%ld checks, %ld failures, %ld decoder reports (%ld from the fault cases)\n",
         nd_check_count(), failures, nd_error_count(), nd_error_count() - expected_errors);
  if (failures == 0 && expected_errors == 0 && nd_check_count() > 0) {
    printf("TEST PASSED\n");
    return 0;
  }
  printf("TEST FAILED\n");
  return 1;
}
