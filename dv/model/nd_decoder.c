/* Lane frames to payloads, payloads to streams, streams to events and markers */

#include <stdio.h>
#include <string.h>

#include "nd_model_priv.h"

#define SCRAMBLER_MASK ((1ULL << 58) - 1)

/* Scrambler x^58 + x^39 + 1 */

unsigned long long nd_scramble(unsigned long long *state, unsigned long long payload) {
  unsigned long long s = *state;
  unsigned long long result = 0;
  for (int i = 0; i < 64; i++) {
    unsigned long long bit = ((payload >> i) ^ (s >> 38) ^ (s >> 57)) & 1;
    result |= bit << i;
    s = ((s << 1) | bit) & SCRAMBLER_MASK;
  }
  *state = s;
  return result;
}

unsigned long long nd_descramble(unsigned long long *state, unsigned long long payload) {
  unsigned long long s = *state;
  unsigned long long result = 0;
  for (int i = 0; i < 64; i++) {
    unsigned long long line = (payload >> i) & 1;
    result |= ((line ^ (s >> 38) ^ (s >> 57)) & 1) << i;
    s = ((s << 1) | line) & SCRAMBLER_MASK;
  }
  *state = s;
  return result;
}

/* Decoder state */

static void start_epoch(nd_decoder_t *decoder) {
  for (int lane = 0; lane < ND_LANES; lane++) {
    decoder->scrambler[lane] = SCRAMBLER_MASK;
    decoder->frames[lane] = 0;
    decoder->words[lane].size = 0;
    decoder->next_word[lane] = 0;
    decoder->last_take[lane] = -1;
    decoder->last_take_crossing[lane] = -1;
    decoder->lane_frames[lane].size = 0;
    decoder->choices[lane].size = 0;
    decoder->layout[lane] = 0;
    for (int input = 0; input < ND_INPUTS; input++) {
      decoder->forwarded[input][lane].size = 0;
      decoder->next_forwarded[input][lane] = 0;
    }
  }
  decoder->next_stream_number = 0;
  decoder->synchronized = 1;
}

void nd_decoder_init(nd_decoder_t *decoder) {
  memset(decoder, 0, sizeof(*decoder));
  start_epoch(decoder);
}

void nd_decoder_free(nd_decoder_t *decoder) {
  for (long i = 0; i < decoder->items.size; i++) {
    ND_FREE(decoder->items.data[i].hits);
    ND_FREE(decoder->items.data[i].timeouts);
  }
  for (long i = 0; i < decoder->forward_items.size; i++) {
    ND_FREE(decoder->forward_items.data[i].hits);
    ND_FREE(decoder->forward_items.data[i].timeouts);
  }
  ND_FREE(decoder->items);
  ND_FREE(decoder->forward_items);
  ND_FREE(decoder->forward_streams);
  ND_FREE(decoder->spans);
  ND_FREE(decoder->layout_idles);
  ND_FREE(decoder->layout_changes);
  ND_FREE(decoder->services);
  for (int lane = 0; lane < ND_LANES; lane++) {
    ND_FREE(decoder->words[lane]);
    ND_FREE(decoder->lane_frames[lane]);
    ND_FREE(decoder->choices[lane]);
    for (int input = 0; input < ND_INPUTS; input++) ND_FREE(decoder->forwarded[input][lane]);
  }
}

void nd_decoder_reset(nd_decoder_t *decoder) {
  nd_decoder_parse(decoder, 0);
  decoder->epoch++;
  start_epoch(decoder);
}

void nd_decoder_frame(nd_decoder_t *decoder, int lane, unsigned sync, unsigned long long payload,
                      long crossing) {
  nd_lane_word_t word;
  nd_service_t service;
  nd_choice_t choice;
  unsigned long long plain;
  unsigned type;
  int own_data;

  if (lane < 0 || lane >= ND_LANES) {
    nd_error("frame on lane %d, which does not exist", lane);
    return;
  }
  plain = nd_descramble(&decoder->scrambler[lane], payload);
  if (decoder->frames[lane] == 0) {
    decoder->first_sync[lane] = sync;
    decoder->first_payload[lane] = plain;
  }
  decoder->frames[lane]++;
  nd_check();
  type = (unsigned)(plain >> 56);
  own_data = sync == ND_SYNC_DATA && (!decoder->layout[lane] || ((plain >> 61) & 3) == 0);

  /* A lane chooses a frame when it hands over the one before */
  service.chosen = decoder->last_take[lane];
  service.chosen_crossing = decoder->last_take_crossing[lane];
  service.epoch = decoder->epoch;
  word.take = decoder->takes;
  word.chosen_crossing = decoder->last_take_crossing[lane];
  choice.crossing = decoder->last_take_crossing[lane];
  choice.kind = sync == ND_SYNC_DATA ? (own_data ? ND_CHOICE_OWN : ND_CHOICE_FORWARDED)
                : sync != ND_SYNC_CONTROL        ? ND_CHOICE_BAD
                : type == ND_BLOCK_IDLE          ? ND_CHOICE_IDLE
                : type == ND_BLOCK_CUT           ? ND_CHOICE_CUT
                : type == ND_BLOCK_READBACK || type == ND_BLOCK_MONITOR ? ND_CHOICE_SERVICE
                                                                        : ND_CHOICE_BAD;
  ND_PUSH(decoder->choices[lane], choice);
  decoder->last_take[lane] = decoder->takes++;
  decoder->last_take_crossing[lane] = crossing;
  ND_PUSH(decoder->lane_frames[lane],
          4 * crossing + 2 * own_data +
              (sync == ND_SYNC_CONTROL && (type == ND_BLOCK_READBACK || type == ND_BLOCK_MONITOR)));

  if (sync == ND_SYNC_DATA) {
    word.payload = plain;
    word.crossing = crossing;
    word.layout = decoder->layout[lane];
    word.cut = 0;
    if (own_data) {
      ND_PUSH(decoder->words[lane], word);
    } else {
      ND_PUSH(decoder->forwarded[((plain >> 61) & 3) - 1][lane], word);
    }
    return;
  }
  if (sync != ND_SYNC_CONTROL) {
    decoder->bad_frames++;
    nd_error("lane %d crossing %ld: sync header %u%u is neither data nor control", lane, crossing,
             (sync >> 1) & 1, sync & 1);
    return;
  }

  service.lane = lane;
  service.type = type;
  service.payload = plain;
  service.crossing = crossing;

  /* A change of the lane's layout closes every forwarded stream open on it, as a cut would */
  {
    int layout = type == ND_BLOCK_IDLE       ? (int)(plain & 1)
                 : type == ND_BLOCK_READBACK ? (int)((plain >> 18) & 1)
                 : type == ND_BLOCK_MONITOR  ? (int)((plain >> 32) & 1)
                                             : decoder->layout[lane];
    if (layout != decoder->layout[lane]) {
      nd_layout_change_t change = {crossing, decoder->epoch, lane, layout};
      ND_PUSH(decoder->layout_changes, change);
      word.payload = plain;
      word.crossing = crossing;
      word.layout = layout;
      word.cut = 1;
      for (int input = 0; input < ND_INPUTS; input++) ND_PUSH(decoder->forwarded[input][lane], word);
    }
  }
  switch (type) {
    case ND_BLOCK_IDLE:
      if (plain & ((1ULL << 56) - 2)) {
        decoder->bad_frames++;
        nd_error("lane %d crossing %ld: idle frame with payload 0x%016llx", lane, crossing, plain);
      }
      decoder->layout[lane] = (int)(plain & 1);
      if (plain & 1) {
        nd_layout_idle_t idle = {crossing, decoder->epoch};
        ND_PUSH(decoder->layout_idles, idle);
      }
      break;
    case ND_BLOCK_READBACK:
      decoder->layout[lane] = (int)((plain >> 18) & 1);
      ND_PUSH(decoder->services, service);
      break;
    case ND_BLOCK_MONITOR:
      decoder->layout[lane] = (int)((plain >> 32) & 1);
      ND_PUSH(decoder->services, service);
      break;
    case ND_BLOCK_CUT: {
      unsigned source = (unsigned)plain & 3;
      if ((plain & ((1ULL << 56) - 4)) != 0 || source == 0) {
        decoder->bad_frames++;
        nd_error("lane %d crossing %ld: cut frame 0x%016llx names no source 1 to 3 or has other "
                 "bits set",
                 lane, crossing, plain);
        break;
      }
      word.payload = plain;
      word.crossing = crossing;
      word.layout = decoder->layout[lane];
      word.cut = 1;
      ND_PUSH(decoder->forwarded[source - 1][lane], word);
      break;
    }
    default:
      decoder->bad_frames++;
      nd_error("lane %d crossing %ld: control frame with block type 0x%02x", lane, crossing,
               service.type);
      break;
  }
}

/* Counter index of a monitor frame: k[4:0] in bits 55:51 and k[5] in bit 50 */
int nd_monitor_index(unsigned long long payload) {
  return (int)((payload >> 51) & 0x1F) | (int)((payload >> 50) & 1) << 5;
}

/* Stream bit reader over the payloads dealt to the lanes. A forwarded stream is read from one
   source's list on one lane, where a cut frame ends it. */

typedef struct {
  nd_decoder_t *decoder;
  nd_lane_word_t **lists;  /* per lane */
  long *list_sizes;
  long *next;              /* first entry of the stream, per lane */
  unsigned lanes;
  unsigned number;
  long payload_index;
  unsigned long long word;
  int bits_left;
  long crossing;
  long position;
  int cut;
  int cut_frame;
  int bad;
} reader_t;

/* Stream bits of a payload, after the new-stream bit, the source and the stream number */
static int payload_bits(const nd_lane_word_t *word, int first) {
  return (word->layout ? 61 : 63) - (first ? 4 : 0);
}

/* Payload k of the stream, or NULL when it has not arrived */
static nd_lane_word_t *stream_word(reader_t *reader, long k) {
  int lane = (int)(k % reader->lanes);
  long index = reader->next[lane] + k / reader->lanes;
  if (index >= reader->list_sizes[lane]) return NULL;
  return &reader->lists[lane][index];
}

static int next_payload(reader_t *reader) {
  nd_lane_word_t *word;
  long k = reader->payload_index + 1;
  word = stream_word(reader, k);
  if (word == NULL) {
    reader->cut = 1;
    return 0;
  }
  if (word->cut) {
    reader->cut_frame = 1;
    return 0;
  }
  reader->payload_index = k;
  reader->crossing = word->crossing;
  reader->word = word->payload;
  if (k < reader->lanes) {
    int bits = payload_bits(word, 1);
    if (!(word->payload >> 63) || ((word->payload >> bits) & 0xF) != reader->number) {
      nd_error("stream %u: first payload on lane %ld is 0x%016llx, expected new-stream bit and "
               "stream number %u",
               reader->number, k, word->payload, reader->number);
      reader->bad = 1;
      return 0;
    }
    reader->bits_left = bits;
  } else {
    if (word->payload >> 63) {
      nd_error("stream %u: payload %ld on lane %ld has the new-stream bit inside the stream",
               reader->number, k, k % reader->lanes);
      reader->bad = 1;
      return 0;
    }
    reader->bits_left = payload_bits(word, 0);
  }
  return 1;
}

static unsigned read_bits(reader_t *reader, int count) {
  unsigned value = 0;
  for (int i = 0; i < count; i++) {
    if (reader->cut || reader->cut_frame || reader->bad) return 0;
    if (reader->bits_left == 0 && !next_payload(reader)) return 0;
    reader->bits_left--;
    reader->position++;
    value = (value << 1) | (unsigned)((reader->word >> reader->bits_left) & 1);
  }
  return value;
}

#define READER_OK(reader) (!(reader)->cut && !(reader)->cut_frame && !(reader)->bad)

/* Maps */

static unsigned read_pattern(reader_t *reader, const unsigned pattern_of[4]) {
  if (read_bits(reader, 1) == 0) return pattern_of[0];
  return pattern_of[2 + read_bits(reader, 1)];
}

/* Node levels: 0 whole map, 1 half, 2 row, 3 pair; pixels are leaves */
static void read_tree(reader_t *reader, const unsigned pattern_of[4], int level, int row, int col,
                      unsigned *map) {
  unsigned pattern = read_pattern(reader, pattern_of);
  for (int child = 0; child < 2; child++) {
    if (!READER_OK(reader)) return;
    if (!(pattern & (2u >> child))) continue;
    switch (level) {
      case 0:
        read_tree(reader, pattern_of, 1, 2 * child, 0, map);
        break;
      case 1:
        read_tree(reader, pattern_of, 2, row + child, 0, map);
        break;
      case 2:
        read_tree(reader, pattern_of, 3, row, 2 * child, map);
        break;
      default:
        *map |= 1u << (row * 4 + col + child);
        break;
    }
  }
}

static int read_record(reader_t *reader, nd_item_t *item, int column, int quarter_row,
                       long address_start) {
  unsigned codes[4], lengths[4], pattern_of[4];
  unsigned half, map = 0;
  long map_start, first_hit, fine_start;
  int offset;

  half = read_bits(reader, 1);
  item->address_bits += reader->position - address_start;
  map_start = reader->position;
  if (item->mode.raw_map) {
    /* pixel (0,0) is the first bit on the wire */
    unsigned wire = read_bits(reader, 16);
    for (unsigned pixel = 0; pixel < 16; pixel++) {
      if (wire & (1u << (15 - pixel))) map |= 1u << pixel;
    }
  } else {
    nd_prefix_codes(item->mode.prefix_table, codes, lengths);
    for (unsigned pattern = 1; pattern < 4; pattern++) {
      unsigned index = lengths[pattern] == 1 ? 0 : codes[pattern];
      pattern_of[index] = pattern;
    }
    read_tree(reader, pattern_of, 0, 0, 0, &map);
  }
  item->map_bits += reader->position - map_start;
  item->records++;
  if (!READER_OK(reader)) return 0;
  if (map == 0) {
    nd_error("stream %u event tag 0x%02x: record at column %d row %d with an empty map",
             reader->number, item->ext_tag, column, quarter_row);
    reader->bad = 1;
    return 0;
  }
  first_hit = item->hits.size;
  for (int pixel = 0; pixel < 16; pixel++) {
    nd_hit_t hit;
    if (!(map & (1u << pixel))) continue;
    hit.row = quarter_row * 4 + pixel / 4;
    hit.col = column * 8 + (int)half * 4 + pixel % 4;
    hit.tot = item->mode.tot_off ? -1 : (int)read_bits(reader, 4);
    hit.fine = -1;
    hit.offset = -1;
    ND_PUSH(item->hits, hit);
  }
  if (!item->mode.fine_time) return READER_OK(reader);

  /* Fine fields: the record's crossing, then a value for each hit in map order */
  fine_start = reader->position;
  offset = (int)read_bits(reader, 2);
  for (long k = first_hit; k < item->hits.size; k++) {
    nd_hit_t *hit = &item->hits.data[k];
    hit->offset = offset;
    if (read_bits(reader, 1) == 0) continue;
    hit->fine = (int)read_bits(reader, 4);
    nd_check();
    if (READER_OK(reader) && hit->fine > 11) {
      nd_error("stream %u event tag 0x%02x: hit row %d col %d with fine value %d, where 0 to 11 "
               "are defined",
               reader->number, item->ext_tag, hit->row, hit->col, hit->fine);
    }
  }
  item->fine_bits += reader->position - fine_start;
  return READER_OK(reader);
}

static void read_event(reader_t *reader, nd_item_t *item) {
  int column = -1;
  int quarter_row = -1;

  item->ext_tag = read_bits(reader, 7);
  item->flags = read_bits(reader, 2);
  item->bcid = item->mode.bcid_enable ? read_bits(reader, 12) : 0;
  item->l1id = item->mode.l1id_enable ? read_bits(reader, 8) : 0;

  while (READER_OK(reader)) {
    long start = reader->position;
    unsigned token = read_bits(reader, 1);
    if (token == 1) {
      unsigned code;
      if (quarter_row < 0) {
        nd_error("stream %u event tag 0x%02x: relative row with no record before it in column %d",
                 reader->number, item->ext_tag, column);
        reader->bad = 1;
        return;
      }
      code = read_bits(reader, 1);
      if (code == 1) code = 2 + read_bits(reader, 1);
      if (code == 2) {
        quarter_row++;
      } else if (code == 3) {
        int row = (int)read_bits(reader, 7);
        /* A field that a cut ends early reads as 0 and is no order fault */
        if (!READER_OK(reader)) return;
        if (row < quarter_row) {
          nd_error("stream %u event tag 0x%02x: column %d row %d after row %d", reader->number,
                   item->ext_tag, column, row, quarter_row);
          reader->bad = 1;
          return;
        }
        nd_check();
        if (READER_OK(reader) && row <= quarter_row + 1) {
          nd_error("stream %u event tag 0x%02x: column %d row %d after row %d sent absolute, "
                   "where the code %s is shorter",
                   reader->number, item->ext_tag, column, row, quarter_row,
                   row == quarter_row ? "0" : "10");
        }
        quarter_row = row;
      }
      read_record(reader, item, column, quarter_row, start);
      continue;
    }
    token = read_bits(reader, 2);
    if (token == 0) {
      item->last_crossing = reader->crossing;
      return;
    }
    if (token == 1) {
      int timeout_column = (int)read_bits(reader, 6);
      if (!READER_OK(reader)) return;
      if (timeout_column < column) {
        nd_error("stream %u event tag 0x%02x: timeout of column %d after column %d",
                 reader->number, item->ext_tag, timeout_column, column);
        reader->bad = 1;
        return;
      }
      column = timeout_column;
      quarter_row = -1;
      ND_PUSH(item->timeouts, column);
      continue;
    }
    {
      int next = token == 2 ? column + 1 : (int)read_bits(reader, 6);
      if (!READER_OK(reader)) return;
      if (token == 3) {
        nd_check();
        if (READER_OK(reader) && next == column + 1) {
          nd_error("stream %u event tag 0x%02x: column %d after column %d sent with 011, where "
                   "010 is shorter",
                   reader->number, item->ext_tag, next, column);
        }
      }
      if (next <= column) {
        nd_error("stream %u event tag 0x%02x: column %d after column %d", reader->number,
                 item->ext_tag, next, column);
        reader->bad = 1;
        return;
      }
      column = next;
      quarter_row = (int)read_bits(reader, 7);
      read_record(reader, item, column, quarter_row, start);
    }
  }
}

/* Stream header from the reader's first payload. With the source field the header always
   takes the extended form, whose fourth bit is the source field. */
static void read_header(reader_t *reader, const nd_lane_word_t *first, nd_mode_t *mode,
                        const char *where) {
  int extended;
  reader->number = (unsigned)(first->payload >> payload_bits(first, 1)) & 0xF;
  reader->word = first->payload;
  reader->crossing = first->crossing;
  reader->bits_left = payload_bits(first, 1);

  memset(mode, 0, sizeof(*mode));
  mode->lanes = read_bits(reader, 2);
  mode->raw_map = read_bits(reader, 1);
  mode->tot_off = read_bits(reader, 1);
  mode->prefix_table = read_bits(reader, 3);
  mode->bcid_enable = read_bits(reader, 1);
  mode->l1id_enable = read_bits(reader, 1);

  /* Lanes field 3 marks the extended header */
  extended = mode->lanes == 3;
  if (extended) {
    mode->lanes = read_bits(reader, 2);
    mode->fine_time = read_bits(reader, 1);
    if (first->layout) mode->source_field = read_bits(reader, 1);
  }
  nd_check();
  if (!READER_OK(reader)) return;
  if (first->layout && (!extended || !mode->source_field)) {
    nd_error("%s crossing %ld: stream %u in the source field layout without the extended header "
             "and its source_field bit",
             where, first->crossing, reader->number);
  } else if (!first->layout && extended && !mode->fine_time) {
    nd_error("%s crossing %ld: stream %u has an extended header with fine_time 0", where,
             first->crossing, reader->number);
  }
}

/* Items up to the end of the stream, and the padding to the end of the round */
static void read_items(reader_t *reader, const nd_mode_t *mode, nd_item_list_t *items,
                       long stream, int epoch, int source) {
  while (READER_OK(reader)) {
    nd_item_t item;
    unsigned prefix = read_bits(reader, 1);
    memset(&item, 0, sizeof(item));
    item.stream = stream;
    item.epoch = epoch;
    item.source = source;
    item.mode = *mode;
    if (prefix == 1) {
      item.kind = ND_ITEM_EVENT;
      read_event(reader, &item);
    } else if (read_bits(reader, 1) == 1) {
      item.kind = ND_ITEM_MARKER;
      item.first_l1id = read_bits(reader, 8);
      item.count = read_bits(reader, 16);
      item.last_crossing = reader->crossing;
      if (READER_OK(reader) && item.count == 0) {
        nd_error("stream %u: marker with a count of 0", reader->number);
      }
    } else {
      break;
    }
    if (!READER_OK(reader)) {
      ND_FREE(item.hits);
      ND_FREE(item.timeouts);
      break;
    }
    ND_PUSH(*items, item);
  }

  if (READER_OK(reader)) {
    if (reader->bits_left > 0 && (reader->word & ((1ULL << reader->bits_left) - 1)) != 0) {
      nd_error("stream %u: nonzero bits after the end of stream (payload 0x%016llx)",
               reader->number, reader->word);
      reader->bad = 1;
    }
    while (READER_OK(reader) && (reader->payload_index + 1) % reader->lanes != 0) {
      if (!next_payload(reader)) break;
      if ((reader->word & ((1ULL << reader->bits_left) - 1)) != 0) {
        nd_error("stream %u: padding payload 0x%016llx is not zero", reader->number, reader->word);
        reader->bad = 1;
      }
    }
  }
}

static void drop_items(nd_item_list_t *items, long from) {
  for (long i = from; i < items->size; i++) {
    ND_FREE(items->data[i].hits);
    ND_FREE(items->data[i].timeouts);
  }
  items->size = from;
}

/* One stream of the chip's own from lane 0's next payload; returns 0 when it has not fully
   arrived */
static int parse_stream(nd_decoder_t *decoder, int final) {
  reader_t reader;
  nd_lane_word_t *first;
  nd_lane_word_t *lists[ND_LANES];
  long sizes[ND_LANES];
  nd_mode_t mode;
  long item_start = decoder->items.size;
  long payloads;

  memset(&reader, 0, sizeof(reader));
  for (int lane = 0; lane < ND_LANES; lane++) {
    lists[lane] = decoder->words[lane].data;
    sizes[lane] = decoder->words[lane].size;
  }
  reader.decoder = decoder;
  reader.lists = lists;
  reader.list_sizes = sizes;
  reader.next = decoder->next_word;
  reader.lanes = 1;
  first = stream_word(&reader, 0);
  if (first == NULL) return 0;

  if (!(first->payload >> 63)) {
    nd_error("lane 0 crossing %ld: payload 0x%016llx where a stream must start has no "
             "new-stream bit",
             first->crossing, first->payload);
    decoder->next_word[0]++;
    decoder->synchronized = 0;
    return 1;
  }
  read_header(&reader, first, &mode, "lane 0");
  if (decoder->synchronized && reader.number != decoder->next_stream_number) {
    nd_error("lane 0 crossing %ld: stream number %u, expected %u", first->crossing, reader.number,
             decoder->next_stream_number);
  }
  reader.lanes = nd_mode_lane_count(mode.lanes);
  read_items(&reader, &mode, &decoder->items, decoder->streams, decoder->epoch, 0);

  if (reader.cut) {
    /* Drop the partial items and wait for the rest */
    drop_items(&decoder->items, item_start);
    if (final) {
      nd_error("stream %u starting at crossing %ld on lane 0 is cut off at the end of the run",
               reader.number, first->crossing);
    }
    return 0;
  }

  payloads = reader.payload_index + 1;
  if (reader.bad) {
    /* Skip to the next new-stream bit on every lane the stream used */
    for (unsigned lane = 0; lane < reader.lanes; lane++) {
      long index = decoder->next_word[lane] + 1;
      while (index < decoder->words[lane].size && !(decoder->words[lane].data[index].payload >> 63))
        index++;
      decoder->next_word[lane] = index;
    }
    decoder->synchronized = 0;
    decoder->streams++;
    return 1;
  }
  {
    nd_stream_span_t span = {decoder->epoch, reader.lanes, first->crossing, first->crossing, mode};
    for (unsigned lane = 0; lane < reader.lanes; lane++) {
      long last = decoder->next_word[lane] + payloads / reader.lanes - 1;
      if (decoder->words[lane].data[last].crossing > span.last_crossing)
        span.last_crossing = decoder->words[lane].data[last].crossing;
      decoder->next_word[lane] += payloads / reader.lanes;
    }
    ND_PUSH(decoder->spans, span);
  }
  decoder->next_stream_number = (reader.number + 1) & 0xF;
  decoder->synchronized = 1;
  decoder->streams++;
  return 1;
}

/*
 * One forwarded stream of a source on one lane. It starts at a new-stream payload and is closed
 * by its end item or by a cut frame of its source on that lane, never by a stream on another
 * lane. Returns 0 when it is still open.
 */
static int parse_forwarded(nd_decoder_t *decoder, int input, int lane, int final) {
  reader_t reader;
  nd_lane_word_t *list = decoder->forwarded[input][lane].data;
  long size = decoder->forwarded[input][lane].size;
  long *next = &decoder->next_forwarded[input][lane];
  nd_lane_word_t *first;
  nd_forward_stream_t stream;
  nd_mode_t mode;
  long item_start = decoder->forward_items.size;
  char where[32];

  if (*next >= size) return 0;
  first = &list[*next];
  snprintf(where, sizeof(where), "lane %d source %d", lane, input + 1);
  /* A cut frame for a source with no open stream on the lane is ignored. The receiver finds
     stream ends only at the next new-stream payload, so one may follow a whole stream. */
  if (first->cut) {
    (*next)++;
    return 1;
  }
  if (!(first->payload >> 63)) {
    nd_error("%s crossing %ld: forwarded payload 0x%016llx where a stream must start has no "
             "new-stream bit",
             where, first->crossing, first->payload);
    (*next)++;
    return 1;
  }

  memset(&reader, 0, sizeof(reader));
  reader.decoder = decoder;
  reader.lists = &list;
  reader.list_sizes = &size;
  reader.next = next;
  reader.lanes = 1;
  read_header(&reader, first, &mode, where);
  nd_check();
  if (READER_OK(&reader) && nd_mode_lane_count(mode.lanes) != 1) {
    nd_error("%s crossing %ld: forwarded stream %u has lane count %u, where a secondary sends "
             "on one lane",
             where, first->crossing, reader.number, nd_mode_lane_count(mode.lanes));
  }
  read_items(&reader, &mode, &decoder->forward_items, decoder->forward_streams.size,
             decoder->epoch, input + 1);
  if (reader.cut && !final) {
    drop_items(&decoder->forward_items, item_start);
    return 0;
  }

  memset(&stream, 0, sizeof(stream));
  stream.epoch = decoder->epoch;
  stream.source = input + 1;
  stream.lane = lane;
  stream.number = reader.number;
  stream.first = *next;
  stream.payloads = reader.payload_index + 1;
  stream.first_crossing = first->crossing;
  stream.last_crossing = list[*next + stream.payloads - 1].crossing;
  stream.input_first = -1;
  if (reader.cut_frame || reader.cut) {
    /* The events that ended before the cut are whole */
    stream.status = reader.cut_frame ? ND_STREAM_CUT : ND_STREAM_OPEN;
    *next += stream.payloads + reader.cut_frame;
    if (reader.cut) {
      nd_error("%s: stream %u from crossing %ld is neither ended nor cut at the end of the run",
               where, reader.number, first->crossing);
    }
  } else if (reader.bad) {
    drop_items(&decoder->forward_items, item_start);
    stream.status = ND_STREAM_BAD;
    *next += stream.payloads;
    while (*next < size && !list[*next].cut && !(list[*next].payload >> 63)) (*next)++;
  } else {
    stream.status = ND_STREAM_ENDED;
    *next += stream.payloads;
  }
  stream.first_item = item_start;
  stream.item_count = decoder->forward_items.size - item_start;
  ND_PUSH(decoder->forward_streams, stream);
  return 1;
}

static int compare_forward_order(const void *a, const void *b) {
  const nd_forward_stream_t *x = a, *y = b;
  if (x->epoch != y->epoch) return x->epoch - y->epoch;
  if (x->source != y->source) return x->source - y->source;
  if (x->unwrapped != y->unwrapped) return x->unwrapped < y->unwrapped ? -1 : 1;
  return x->first_crossing < y->first_crossing ? -1 : x->first_crossing > y->first_crossing;
}

static int compare_forward_arrival(const void *a, const void *b) {
  const nd_forward_stream_t *x = a, *y = b;
  if (x->epoch != y->epoch) return x->epoch - y->epoch;
  if (x->source != y->source) return x->source - y->source;
  return x->first_crossing < y->first_crossing ? -1 : x->first_crossing > y->first_crossing;
}

/* One source's streams ordered by stream number. Numbers wrap at 16, so each is counted on from
   the stream that arrived before it, which lane delays can move by less than eight streams. */
static void order_forwarded(nd_decoder_t *decoder, long from) {
  nd_forward_stream_t *streams = decoder->forward_streams.data + from;
  long count = decoder->forward_streams.size - from;
  if (count > 1) qsort(streams, (size_t)count, sizeof(*streams), compare_forward_arrival);
  for (long i = 0; i < count; i++) {
    if (i == 0 || streams[i].source != streams[i - 1].source) {
      streams[i].unwrapped = streams[i].number;
    } else {
      long previous = streams[i - 1].unwrapped;
      long step = ((long)streams[i].number - previous) & 0xF;
      streams[i].unwrapped = step < 8 ? previous + step : previous + step - 16;
    }
  }
  if (count > 1) qsort(streams, (size_t)count, sizeof(*streams), compare_forward_order);
}

void nd_decoder_parse(nd_decoder_t *decoder, int final) {
  long forward_from = decoder->forward_streams.size;
  while (forward_from > 0 && decoder->forward_streams.data[forward_from - 1].epoch == decoder->epoch)
    forward_from--;
  while (parse_stream(decoder, final)) {
  }
  for (int input = 0; input < ND_INPUTS; input++) {
    for (int lane = 0; lane < ND_LANES; lane++) {
      while (parse_forwarded(decoder, input, lane, final)) {
      }
    }
  }
  order_forwarded(decoder, forward_from);
  if (final) {
    for (int lane = 1; lane < ND_LANES; lane++) {
      long left = decoder->words[lane].size - decoder->next_word[lane];
      if (left > 0 && decoder->next_word[0] >= decoder->words[0].size) {
        nd_error("lane %d: %ld data payloads belong to no stream", lane, left);
      }
    }
  }
}
