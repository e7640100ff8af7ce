/* Stream encoder of the unit tests, written from the data format alone */

#ifndef ND_TEST_ENCODER_H
#define ND_TEST_ENCODER_H

#include <stdlib.h>
#include <string.h>

#include "../nd_model_priv.h"

/* Independent stream encoder */

typedef struct {
  unsigned char *bits;
  long size;
  long capacity;
} bit_string_t;

static void put_bits(bit_string_t *string, unsigned value, int count) {
  for (int i = count - 1; i >= 0; i--) {
    if (string->size == string->capacity) {
      string->capacity = string->capacity ? 2 * string->capacity : 1024;
      string->bits = realloc(string->bits, (size_t)string->capacity);
    }
    string->bits[string->size++] = (unsigned char)((value >> i) & 1);
  }
}

static void put_code(bit_string_t *string, const char *code) {
  for (; *code; code++) put_bits(string, (unsigned)(*code - '0'), 1);
}

/* Codeword strings of the spec's table, per prefix_table, for patterns 01, 10, 11 */
static const char *const tree_codes[8][3] = {
    {"0", "10", "11"}, {"0", "11", "10"}, {"10", "0", "11"}, {"11", "0", "10"},
    {"10", "11", "0"}, {"11", "10", "0"}, {"0", "10", "11"}, {"0", "10", "11"},
};

typedef struct {
  int column;
  int quarter_row;
  int half;
  unsigned map;
  unsigned tot[16];
  unsigned offset;     /* crossing in the trigger's window, sent with fine_time */
  unsigned fine_sent;  /* pixels whose fine value follows */
  unsigned fine[16];
} record_t;

typedef struct {
  int is_marker;
  nd_mode_t mode;
  unsigned ext_tag, flags, bcid, l1id;
  record_t records[64];
  int record_count;
  int timeout_column[4];
  int timeout_after[4];
  int timeout_count;
  unsigned first_l1id, count;
} test_item_t;

/* Set to send every row and column absolute, which the decoder must report */
static int long_tokens;

/* Children of a node as a list of pixel bit sets */
static void put_tree(bit_string_t *string, unsigned table, unsigned map, const unsigned *pixels,
                     int width) {
  unsigned first = 0, second = 0;
  int half = width / 2;
  for (int i = 0; i < half; i++) first |= map & (1u << pixels[i]);
  for (int i = half; i < width; i++) second |= map & (1u << pixels[i]);
  put_code(string, tree_codes[table][(first ? 2 : 0) + (second ? 1 : 0) - 1]);
  if (half == 1) return;
  if (first) put_tree(string, table, map, pixels, half);
  if (second) put_tree(string, table, map, pixels + half, half);
}

static void put_map(bit_string_t *string, const nd_mode_t *mode, unsigned map) {
  /* Pixels in tree order: halves, rows, pairs, pixels is plain raster order */
  static const unsigned raster[16] = {0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15};
  if (mode->raw_map) {
    /* pixel (0,0) first */
    for (unsigned pixel = 0; pixel < 16; pixel++) put_bits(string, (map >> pixel) & 1u, 1);
  } else {
    put_tree(string, mode->prefix_table, map, raster, 16);
  }
}

static void put_event(bit_string_t *string, const test_item_t *event) {
  const nd_mode_t *mode = &event->mode;
  int column = -1, row = -1, next_timeout = 0;
  put_bits(string, 1, 1);
  put_bits(string, event->ext_tag, 7);
  put_bits(string, event->flags, 2);
  if (mode->bcid_enable) put_bits(string, event->bcid, 12);
  if (mode->l1id_enable) put_bits(string, event->l1id, 8);
  for (int r = 0; r <= event->record_count; r++) {
    while (next_timeout < event->timeout_count && event->timeout_after[next_timeout] == r) {
      put_code(string, "001");
      put_bits(string, (unsigned)event->timeout_column[next_timeout], 6);
      column = event->timeout_column[next_timeout];
      row = -1;
      next_timeout++;
    }
    if (r == event->record_count) break;
    const record_t *record = &event->records[r];
    if (record->column == column && row >= 0) {
      put_bits(string, 1, 1);
      if (record->quarter_row == row && !long_tokens) {
        put_code(string, "0");
      } else if (record->quarter_row == row + 1 && !long_tokens) {
        put_code(string, "10");
      } else {
        put_code(string, "11");
        put_bits(string, (unsigned)record->quarter_row, 7);
      }
    } else {
      if (record->column == column + 1 && !long_tokens) {
        put_code(string, "010");
      } else {
        put_code(string, "011");
        put_bits(string, (unsigned)record->column, 6);
      }
      put_bits(string, (unsigned)record->quarter_row, 7);
    }
    column = record->column;
    row = record->quarter_row;
    put_bits(string, (unsigned)record->half, 1);
    put_map(string, mode, record->map);
    if (!mode->tot_off) {
      for (int pixel = 0; pixel < 16; pixel++) {
        if (record->map & (1u << pixel)) put_bits(string, record->tot[pixel], 4);
      }
    }
    if (mode->fine_time) {
      put_bits(string, record->offset, 2);
      for (int pixel = 0; pixel < 16; pixel++) {
        if (!(record->map & (1u << pixel))) continue;
        put_bits(string, (record->fine_sent >> pixel) & 1u, 1);
        if ((record->fine_sent >> pixel) & 1u) put_bits(string, record->fine[pixel], 4);
      }
    }
  }
  put_code(string, "000");
}

/* Payloads of one stream in dealing order. With the source field, bits 62:61 are left 0 for
   the chip's own data. */
static long stream_payloads(const nd_mode_t *mode, unsigned number, const test_item_t *items,
                            int count, unsigned long long *payloads) {
  bit_string_t string = {0};
  unsigned lanes = nd_mode_lane_count(mode->lanes);
  long position = 0, total = 0;
  int extended = mode->fine_time || mode->source_field;
  put_bits(&string, extended ? 3 : mode->lanes, 2);
  put_bits(&string, mode->raw_map, 1);
  put_bits(&string, mode->tot_off, 1);
  put_bits(&string, mode->prefix_table, 3);
  put_bits(&string, mode->bcid_enable, 1);
  put_bits(&string, mode->l1id_enable, 1);
  if (extended) {
    put_bits(&string, mode->lanes, 2);
    put_bits(&string, mode->fine_time, 1);
    if (mode->source_field) put_bits(&string, 1, 1);
  }
  for (int i = 0; i < count; i++) {
    if (items[i].is_marker) {
      put_code(&string, "01");
      put_bits(&string, items[i].first_l1id, 8);
      put_bits(&string, items[i].count, 16);
    } else {
      put_event(&string, &items[i]);
    }
  }
  put_code(&string, "00");
  while (position < string.size || total % lanes != 0) {
    unsigned long long word = 0;
    int room = mode->source_field ? 61 : 63;
    if (total < lanes) {
      room -= 4;
      word = 1ULL << 63 | (unsigned long long)number << room;
    }
    for (int bit = room - 1; bit >= 0; bit--) {
      if (position < string.size && string.bits[position]) word |= 1ULL << bit;
      position++;
    }
    payloads[total++] = word;
  }
  free(string.bits);
  return total;
}

#endif
