/* Fine time of arrival in the reference model and scoreboard, values worked out by hand */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../nd_model.h"
#include "../nd_model_priv.h"
#include "nd_test_encoder.h"

enum { ROWS = 16, COLS = 16, CHIP = 2, LATENCY = 500, BCR_CROSSING = 8, RUN_END = 2400 };

enum {
  REG_TRIG_WINDOW = 0x02,
  REG_OUTPUT_MODE = 0x04,
  REG_CAL_CONTROL = 0x0D,
  REG_INJECT_ROW_MASK = 0x0E,
  REG_PIX_ROW = 0x10,
  REG_PIX_PAIR = 0x11,
  REG_PIX_WRITE = 0x12
};

/* OUTPUT_MODE with BCID and L1ID, without and with fine_time */
enum { MODE_PLAIN = 0x0060, MODE_FINE = 0x0260 };

/* Pixel bytes: fine_enable and inject_enable */
enum { FINE = 0x80, INJECT = 0x20 };

static long failures;

static void expect(int condition, const char *what) {
  if (!condition) {
    failures++;
    printf("FAIL: %s\n", what);
  }
}

/* Symbols, one every four crossings, SYNC where nothing is queued */

static unsigned schedule[RUN_END / 4];
static unsigned char scheduled[RUN_END / 4];
static long program_at;

/* Triggers go into the symbol of the first strobe after their crossing, bit 3 - t mod 4, and
   every trigger of one symbol shares its tag */
static unsigned trigger_bits[RUN_END / 4];
static unsigned trigger_tag[RUN_END / 4];

static void start_run(void) {
  memset(scheduled, 0, sizeof(scheduled));
  memset(trigger_bits, 0, sizeof(trigger_bits));
  program_at = 12;
  nd_model_init(ROWS, COLS, CHIP);
  nd_model_option("free_service_positions", 1);
}

static void put_symbol(long crossing, unsigned code, unsigned data) {
  schedule[crossing / 4] = nd_model_make_symbol(code, data);
  scheduled[crossing / 4] = 1;
}

static void queue_symbol(unsigned code, unsigned data) {
  while (scheduled[program_at / 4]) program_at += 4;
  put_symbol(program_at, code, data);
  program_at += 4;
}

/* Returns the crossing of the write's last symbol */
static long write_register(unsigned address, unsigned value) {
  queue_symbol(5, CHIP << 6 | address >> 2);
  queue_symbol(0, (address & 3) << 7 | (value >> 9 & 0x7F));
  queue_symbol(0, value & 0x1FF);
  return program_at - 4;
}

static long write_pixel_pair(int row, int pair, unsigned low, unsigned high) {
  write_register(REG_PIX_ROW, (unsigned)row);
  write_register(REG_PIX_PAIR, (unsigned)pair);
  return write_register(REG_PIX_WRITE, low | high << 8);
}

/* Every pixel of columns 0 to 7 selected, columns 8 to 15 left at 0 */
static void select_left_half(unsigned byte) {
  for (int pair = 0; pair < 4; pair++) {
    write_register(REG_PIX_PAIR, 0x8000u | (unsigned)pair);
    write_register(REG_PIX_WRITE, byte | byte << 8);
  }
}

static int trigger_bit(long t) { return 3 - (int)(t % 4); }

static void trigger(long t, unsigned tag) {
  long slot = (t + 1 + trigger_bit(t)) / 4;
  trigger_bits[slot] |= 1u << trigger_bit(t);
  trigger_tag[slot] = tag;
}

static void run_symbols(void) {
  put_symbol(BCR_CROSSING, 2, 0);
  for (long s = 4; s < RUN_END; s += 4) {
    unsigned symbol = nd_model_make_symbol(4, 0);
    if (trigger_bits[s / 4]) {
      expect(!scheduled[s / 4], "a trigger and a command need the same symbol");
      symbol = nd_model_make_symbol(1, trigger_bits[s / 4] << 5 | trigger_tag[s / 4]);
    } else if (scheduled[s / 4]) {
      symbol = schedule[s / 4];
    }
    nd_model_symbol(s, symbol);
  }
}

/* Window cycles of crossing n: 0 to 2 are phases 9 to 11 of n-1, 3 to 11 phases 0 to 8 of n */
static void level_at_cycle(int row, int col, long crossing, int cycle, int value) {
  if (cycle < 3) {
    nd_model_disc_phase(crossing - 1, cycle + 9, row * COLS + col, value);
  } else {
    nd_model_disc_phase(crossing, cycle - 3, row * COLS + col, value);
  }
}

/* High from a window cycle of one crossing to a window cycle of a later one */
static void pulse(int row, int col, long from, int from_cycle, long to, int to_cycle) {
  level_at_cycle(row, col, from, from_cycle, 1);
  level_at_cycle(row, col, to, to_cycle, 0);
}

/* Events */

static unsigned long long lane_state;
static unsigned stream_number;
static long stream_crossing;
static unsigned next_l1id;

static void event_header(test_item_t *item, long t, unsigned tag, unsigned mode) {
  memset(item, 0, sizeof(*item));
  item->mode.bcid_enable = 1;
  item->mode.l1id_enable = 1;
  item->mode.fine_time = (mode >> 9) & 1;
  item->ext_tag = tag << 2 | (unsigned)trigger_bit(t);
  item->bcid = (unsigned)(t - BCR_CROSSING) & 0xFFF;
  item->l1id = next_l1id++;
}

/* A hit in the record of its address and window crossing; fine is -1 for none */
static void add_hit(test_item_t *item, int row, int col, unsigned tot, int offset, int fine) {
  record_t *record = NULL;
  int column = col / 8, quarter_row = row / 4, half = (col % 8) / 4;
  int pixel = (row % 4) * 4 + col % 4;
  for (int r = 0; r < item->record_count; r++) {
    record_t *candidate = &item->records[r];
    if (candidate->column == column && candidate->quarter_row == quarter_row &&
        candidate->half == half && (!item->mode.fine_time || (int)candidate->offset == offset) &&
        !(candidate->map & (1u << pixel)))
      record = candidate;
  }
  if (record == NULL) {
    record = &item->records[item->record_count++];
    record->column = column;
    record->quarter_row = quarter_row;
    record->half = half;
    record->offset = (unsigned)offset;
  }
  record->map |= 1u << pixel;
  record->tot[pixel] = tot;
  if (fine >= 0) {
    record->fine_sent |= 1u << pixel;
    record->fine[pixel] = (unsigned)fine;
  }
}

static int compare_record(const void *a, const void *b) {
  const record_t *x = a, *y = b;
  if (x->column != y->column) return x->column - y->column;
  if (x->quarter_row != y->quarter_row) return x->quarter_row - y->quarter_row;
  if (x->half != y->half) return x->half - y->half;
  return (int)x->offset - (int)y->offset;
}

static void send_events(test_item_t *items, int count) {
  unsigned long long payloads[256];
  long total;
  for (int i = 0; i < count; i++) {
    qsort(items[i].records, (size_t)items[i].record_count, sizeof(record_t), compare_record);
  }
  total = stream_payloads(&items[0].mode, stream_number, items, count, payloads);
  for (long k = 0; k < total; k++) {
    nd_model_frame(0, ND_SYNC_DATA, nd_scramble(&lane_state, payloads[k]), stream_crossing + k);
  }
  stream_number = (stream_number + 1) & 0xF;
  stream_crossing += total;
}

static void start_events(long crossing) {
  lane_state = (1ULL << 58) - 1;
  stream_number = 0;
  stream_crossing = crossing;
  next_l1id = 0;
}

static int finish(const char *scenario, const char *fault) {
  int errors = nd_model_finish();
  printf("%s with fault '%s': %d errors, %ld checks\n", scenario, fault, errors, nd_model_checks());
  return errors;
}

/*
 * A selected pixel rising at every window cycle. Pixel (i / 4, i % 4) rises in window cycle i
 * of crossing 300 and stays high for two crossings, and pixel (4 + i / 4, i % 4) rises in
 * cycle i of crossing 320 after a one-cycle pulse in cycle i - 2. Pixel (0, 8), not selected,
 * rises beside them and has no value.
 */
enum {
  CYCLES_CLEAN,
  CYCLES_FINE_OFF,
  CYCLES_OFF_BY_ONE,
  CYCLES_VALUE_MISSING,
  CYCLES_VALUE_UNSELECTED,
  CYCLES_FIRST_PULSE,
  CYCLES_WRONG_CROSSING,
  CYCLES_HEADER_MODE,
  CYCLES_COUNT
};

static const char *const cycles_name[CYCLES_COUNT] = {
    "none", "none, with fine_time off", "value one cycle late", "value left out",
    "value of an unselected pixel", "value of an earlier pulse", "crossing 1 of a window of 1",
    "fine fields with fine_time off"};

static int run_cycles(int fault) {
  test_item_t items[2];
  unsigned mode = fault == CYCLES_FINE_OFF || fault == CYCLES_HEADER_MODE ? MODE_PLAIN : MODE_FINE;
  unsigned sent_mode = fault == CYCLES_HEADER_MODE ? MODE_FINE : mode;
  start_run();
  write_register(REG_OUTPUT_MODE, mode);
  select_left_half(FINE);
  trigger(300 + LATENCY, 1);
  trigger(320 + LATENCY, 2);
  run_symbols();

  for (int i = 0; i < 12; i++) {
    pulse(i / 4, i % 4, 300, i, 302, 0);
    if (i >= 2) pulse(4 + i / 4, i % 4, 320, i - 2, 320, i - 1);
    pulse(4 + i / 4, i % 4, 320, i, 321, 5);
  }
  pulse(0, 8, 300, 4, 301, 7);

  start_events(1000);
  event_header(&items[0], 300 + LATENCY, 1, sent_mode);
  event_header(&items[1], 320 + LATENCY, 2, sent_mode);
  for (int i = 0; i < 12; i++) {
    int first = i, second = i;
    if (i == 5 && fault == CYCLES_OFF_BY_ONE) first = 6;
    if (i == 0 && fault == CYCLES_VALUE_MISSING) first = -1;
    if (i == 7 && fault == CYCLES_FIRST_PULSE) second = 5;
    add_hit(&items[0], i / 4, i % 4, 2, fault == CYCLES_WRONG_CROSSING && i == 3 ? 1 : 0, first);
    add_hit(&items[1], 4 + i / 4, i % 4, 1, 0, second);
  }
  add_hit(&items[0], 0, 8, 1, 0, fault == CYCLES_VALUE_UNSELECTED ? 4 : -1);
  send_events(items, 2);
  return finish("rise at every window cycle", cycles_name[fault]);
}

/*
 * Pulses before the real rise, in the region of rows 0-1 and columns 0-1 at crossing 400:
 * (0,0) is high in cycles 1 to 3 and again from 9, value 9;
 * (0,1) is high in cycles 2 to 5 only, which the sample never sees, beside the hit of (0,0);
 * (1,0) is high in cycles 0 to 2 and again from 7, value 7.
 * (1,1) is high in cycles 4 to 10 of crossing 401, low at its sample, and rises in cycle 0 of
 * 402, so its value is 0 in 402.
 */
enum {
  PULSES_CLEAN,
  PULSES_FIRST_RISE,
  PULSES_SHORT_PULSE_SENT,
  PULSES_FIRST_OF_TWO,
  PULSES_CYCLE_ZERO,
  PULSES_COUNT
};

static const char *const pulses_name[PULSES_COUNT] = {
    "none", "value of the first pulse", "hit of a pulse that fell before the sample",
    "value of the first of two rises", "rise just after a low sample left without a value"};

static int run_pulses(int fault) {
  test_item_t items[2];
  start_run();
  write_register(REG_OUTPUT_MODE, MODE_FINE);
  select_left_half(FINE);
  trigger(400 + LATENCY, 3);
  trigger(402 + LATENCY, 3);
  run_symbols();

  pulse(0, 0, 400, 1, 400, 4);
  pulse(0, 0, 400, 9, 401, 3);
  pulse(0, 1, 400, 2, 400, 6);
  pulse(1, 0, 400, 0, 400, 3);
  pulse(1, 0, 400, 7, 402, 0);
  pulse(1, 1, 401, 4, 401, 11);
  pulse(1, 1, 402, 0, 403, 0);

  start_events(1000);
  event_header(&items[0], 400 + LATENCY, 3, MODE_FINE);
  add_hit(&items[0], 0, 0, 1, 0, fault == PULSES_FIRST_RISE ? 1 : 9);
  add_hit(&items[0], 1, 0, 2, 0, fault == PULSES_FIRST_OF_TWO ? 0 : 7);
  if (fault == PULSES_SHORT_PULSE_SENT) add_hit(&items[0], 0, 1, 1, 0, 2);
  event_header(&items[1], 402 + LATENCY, 3, MODE_FINE);
  add_hit(&items[1], 1, 1, 1, 0, fault == PULSES_CYCLE_ZERO ? -1 : 0);
  send_events(items, 2);
  return finish("pulses before the real rise", pulses_name[fault]);
}

/*
 * Pixels of one region at different cycles, beside an unselected one. Row 5 of pair 2 is
 * written again, so that (5,4) keeps fine_enable and (5,5) loses it. In crossing 500, (4,4)
 * rises in cycle 2, (4,5) in cycle 7, (5,4) in cycle 11 and (5,5) in cycle 5. In the next
 * region (4,6) rises in cycle 9 of crossing 510 and (4,7) in cycle 1 of crossing 511.
 */
enum { REGION_CLEAN, REGION_SHARED_VALUE, REGION_UNSELECTED_VALUE, REGION_SWAPPED, REGION_COUNT };

static const char *const region_name[REGION_COUNT] = {
    "none", "one value for the whole region", "value of the unselected pixel",
    "values of two pixels swapped"};

static int run_region(int fault) {
  test_item_t items[3];
  start_run();
  write_register(REG_OUTPUT_MODE, MODE_FINE);
  select_left_half(FINE);
  write_pixel_pair(5, 2, FINE, 0);
  trigger(500 + LATENCY, 4);
  trigger(510 + LATENCY, 5);
  trigger(511 + LATENCY, 5);
  run_symbols();

  pulse(4, 4, 500, 2, 501, 0);
  pulse(4, 5, 500, 7, 501, 0);
  pulse(5, 4, 500, 11, 501, 0);
  pulse(5, 5, 500, 5, 501, 0);
  pulse(4, 6, 510, 9, 512, 0);
  pulse(4, 7, 511, 1, 512, 0);

  start_events(1100);
  event_header(&items[0], 500 + LATENCY, 4, MODE_FINE);
  add_hit(&items[0], 4, 4, 1, 0, fault == REGION_SWAPPED ? 7 : 2);
  add_hit(&items[0], 4, 5, 1, 0, fault == REGION_SWAPPED || fault == REGION_SHARED_VALUE ? 2 : 7);
  add_hit(&items[0], 5, 4, 1, 0, fault == REGION_SHARED_VALUE ? 2 : 11);
  add_hit(&items[0], 5, 5, 1, 0, fault == REGION_UNSELECTED_VALUE ? 5 : -1);
  event_header(&items[1], 510 + LATENCY, 5, MODE_FINE);
  add_hit(&items[1], 4, 6, 2, 0, 9);
  event_header(&items[2], 511 + LATENCY, 5, MODE_FINE);
  add_hit(&items[2], 4, 7, 1, 0, 1);
  send_events(items, 3);
  return finish("pixels of one region", region_name[fault]);
}

/*
 * Windows of W crossings. TRIG_WINDOW settles at once, as the table is empty, and triggers
 * are taken again 1,024 crossings later. Pixel (k, 0) rises in cycle 2 + k of crossing
 * 1200 + k for k below W, (0, 0) again in cycle 3 of 1200 + W, and (0, 3) in cycle 4 of 1200
 * and, where W is 3 or more, in cycle 8 of 1199 + W. A pixel cannot fire twice in a window of
 * two, as it would have to be low at the sample between. Trigger A selects 1200 to 1199 + W
 * and trigger B, of the next crossing, 1201 to 1200 + W, so a hit that both select has one
 * value and crossings one apart.
 */
enum { WINDOW_CLEAN, WINDOW_OFFSET, WINDOW_SECOND_VALUE, WINDOW_MERGED_RECORD, WINDOW_COUNT };

static const char *const window_name[WINDOW_COUNT] = {
    "none", "trigger A's crossing given for trigger B", "second firing with the first's value",
    "two crossings in one record"};

/* Moves every hit of the first record's address into the first record */
static void merge_records(test_item_t *item) {
  record_t *record = &item->records[0];
  for (int r = 1; r < item->record_count; r++) {
    record_t *other = &item->records[r];
    if (other->column != record->column || other->quarter_row != record->quarter_row ||
        other->half != record->half)
      continue;
    for (int pixel = 0; pixel < 16; pixel++) {
      unsigned bit = 1u << pixel;
      if (!(other->map & bit) || (record->map & bit)) continue;
      record->map |= bit;
      record->tot[pixel] = other->tot[pixel];
      record->fine[pixel] = other->fine[pixel];
      record->fine_sent |= other->fine_sent & bit;
      other->map &= ~bit;
      other->fine_sent &= ~bit;
    }
  }
  for (int r = item->record_count - 1; r > 0; r--) {
    if (item->records[r].map != 0) continue;
    item->records[r] = item->records[--item->record_count];
  }
}

static int run_window(int window, int fault) {
  test_item_t items[2];
  long first = 1200, a = first + LATENCY + window - 1;
  char scenario[64];
  start_run();
  write_register(REG_OUTPUT_MODE, MODE_FINE);
  write_register(REG_TRIG_WINDOW, (unsigned)(window - 1));
  select_left_half(FINE);
  trigger(a, 6);
  trigger(a + 1, 6);
  run_symbols();

  for (int k = 0; k < window; k++) pulse(k, 0, first + k, 2 + k, first + k + 1, 0);
  pulse(0, 0, first + window, 3, first + window + 1, 0);
  pulse(0, 3, first, 4, first + 1, 0);
  if (window >= 3) pulse(0, 3, first + window - 1, 8, first + window, 0);

  start_events(2000);
  for (int e = 0; e < 2; e++) {
    event_header(&items[e], a + e, 6, MODE_FINE);
    for (int k = e; k < window; k++) {
      int offset = k - e;
      if (fault == WINDOW_OFFSET && e == 1 && k == window - 1) offset = k;
      add_hit(&items[e], k, 0, 1, offset, 2 + k);
    }
    if (e == 0) add_hit(&items[e], 0, 3, 1, 0, 4);
    if (e == 1) add_hit(&items[e], 0, 0, 1, window - 1, 3);
    if (window >= 3)
      add_hit(&items[e], 0, 3, 1, window - 1 - e, fault == WINDOW_SECOND_VALUE ? 4 : 8);
  }
  if (fault == WINDOW_MERGED_RECORD) merge_records(&items[0]);
  send_events(items, 2);
  snprintf(scenario, sizeof(scenario), "window of %d", window);
  return finish(scenario, window_name[fault]);
}

/*
 * Lock lost from crossing 201 and regained for 211, and the strobe of 212, the first taken,
 * comes late. Crossing 211 is then 12 + late cycles long, and the edges of 212, and of 213
 * from 4 cycles late on, stay on the old grid. With B the cycle of the edge of 212, the
 * edges and windows work out as follows, cycles counted from phase 0 of crossing 0:
 *
 *   late  edge 212  edge 213  edge 214  long window  rises (crossing, phase): edge, value
 *    2    B         B + 14    B + 26    213          (213, 0): 213 none, (213, 5): 213 none,
 *                                                    (214, 0): 214 value 3
 *    6    B         B + 12    B + 30    214          (213, 0): 213 value 9, (213, 1): 213
 *                                                    value 10, (214, 0): 214 none,
 *                                                    (213, 5): 214 none, (215, 0): 215 value 3
 *   10    B         B + 12    B + 34    214          (213, 0): 214 none, (212, 5): 213 value 6,
 *                                                    (212, 11): 214 none, (215, 0): 215 value 3
 *
 * Every pixel falls at phase 0 of crossing 220.
 */
typedef struct {
  long crossing;
  int phase;
  long edge;
  int fine;
} late_rise_t;

static const late_rise_t late_rises[3][5] = {
    {{213, 0, 213, -1}, {213, 5, 213, -1}, {214, 0, 214, 3}},
    {{213, 0, 213, 9}, {213, 1, 213, 10}, {214, 0, 214, -1}, {213, 5, 214, -1}, {215, 0, 215, 3}},
    {{213, 0, 214, -1}, {212, 5, 213, 6}, {212, 11, 214, -1}, {215, 0, 215, 3}},
};

enum { LATE_CLEAN, LATE_VALUE_IN_LONG_WINDOW, LATE_WRONG_EDGE, LATE_COUNT };

static const char *const late_name[LATE_COUNT] = {"none", "value in the long window",
                                                  "hit a crossing early"};

static int run_late(int variant, int fault) {
  static const int lateness[3] = {2, 6, 10};
  test_item_t items[3];
  int events = 0;
  long edges[3];
  char scenario[64];
  start_run();
  write_register(REG_OUTPUT_MODE, MODE_FINE);
  select_left_half(FINE);
  nd_model_lock_exact(200, 201, 0);
  nd_model_lock_exact(210, 211, 1);
  nd_model_strobe_late(212, lateness[variant]);
  for (long edge = 213; edge <= 215; edge++) {
    for (int r = 0; r < 5; r++) {
      if (late_rises[variant][r].edge == edge && late_rises[variant][r].crossing != 0) {
        edges[events++] = edge;
        trigger(edge + LATENCY, 8);
        break;
      }
    }
  }
  run_symbols();

  start_events(1000);
  for (int e = 0; e < events; e++) event_header(&items[e], edges[e] + LATENCY, 8, MODE_FINE);
  for (int r = 0; r < 5; r++) {
    const late_rise_t *rise = &late_rises[variant][r];
    int fine = rise->fine;
    long edge = rise->edge;
    if (rise->crossing == 0) continue;
    nd_model_disc_phase(rise->crossing, rise->phase, r, 1);
    nd_model_disc_phase(220, 0, r, 0);
    if (fault == LATE_VALUE_IN_LONG_WINDOW && fine < 0) fine = 5;
    if (fault == LATE_WRONG_EDGE && edge != rise->crossing) edge = rise->crossing;
    for (int e = 0; e < events; e++) {
      if (edges[e] == edge) add_hit(&items[e], 0, r, (unsigned)(220 - rise->edge), 0, fine);
    }
  }
  send_events(items, events);
  snprintf(scenario, sizeof(scenario), "strobe %d cycles late", lateness[variant]);
  return finish(scenario, late_name[fault]);
}

/*
 * Digital injection at every fine phase. Column 1 has fine_enable and inject_enable in every
 * row, column 2 inject_enable only. The row mask starts at row 0 and steps, so injection p
 * goes into rows p mod 8 and 8 + p mod 8, and no region takes more than four. For phase p
 * the CAL_CONTROL write starts in crossing 200 + 24p and the CAL command's last symbol comes
 * in 216 + 24p with a delay of 8, so the injection fires in 224 + 24p. Phases 12 to 15 are
 * taken as 11.
 */
enum { INJECT_CLEAN, INJECT_PHASE_AS_SENT, INJECT_PHASE_LATE, INJECT_VALUE_UNSELECTED, INJECT_COUNT };

static const char *const inject_name[INJECT_COUNT] = {
    "none", "phase 13 not taken as 11", "phase 4 reported as 5", "value of the unselected pixel"};

static int run_injection(int fault) {
  test_item_t items[16];
  start_run();
  write_register(REG_OUTPUT_MODE, MODE_FINE);
  write_register(REG_PIX_PAIR, 0x8000);
  write_register(REG_PIX_WRITE, (FINE | INJECT) << 8);
  write_register(REG_PIX_PAIR, 0x8001);
  write_register(REG_PIX_WRITE, INJECT);
  write_register(REG_INJECT_ROW_MASK, 0x01);
  for (int p = 0; p < 16; p++) {
    program_at = 200 + 24 * p;
    write_register(REG_CAL_CONTROL, 1u | 1u << 4 | (unsigned)p << 5);
    queue_symbol(7, CHIP << 6 | 1u << 4);
    queue_symbol(0, 8);
    trigger(224 + 24 * p + LATENCY, 9);
  }
  run_symbols();

  start_events(1400);
  for (int p = 0; p < 16; p++) {
    int fine = p > 11 ? 11 : p;
    if (fault == INJECT_PHASE_AS_SENT && p == 13) fine = 13;
    if (fault == INJECT_PHASE_LATE && p == 4) fine = 5;
    event_header(&items[p], 224 + 24 * p + LATENCY, 9, MODE_FINE);
    for (int row = p % 8; row < ROWS; row += 8) {
      add_hit(&items[p], row, 1, 1, 0, fine);
      add_hit(&items[p], row, 2, 1, 0, fault == INJECT_VALUE_UNSELECTED && p == 7 ? 7 : -1);
    }
  }
  send_events(items, 16);
  return finish("digital injection", inject_name[fault]);
}

/*
 * A write of fine_enable to (3,0) and (3,1) with its last symbol in crossing w goes into the
 * word of w + 2 and selects from w + 3 on, or, when an injection fires in w + 2, into the
 * word of w + 3 and selects from w + 4 on. (3,0) rises in cycle 6 of w + 2 and w + 4, (3,1)
 * in cycle 6 of w + 3.
 */
enum { ENABLE_CLEAN, ENABLE_EARLY, ENABLE_INJECTION, ENABLE_INJECTION_IGNORED, ENABLE_COUNT };

static const char *const enable_name[ENABLE_COUNT] = {
    "none", "selected a crossing early", "none, with an injection in the word",
    "injection word not skipped"};

static int run_enable(int fault) {
  test_item_t items[3];
  int injection = fault == ENABLE_INJECTION || fault == ENABLE_INJECTION_IGNORED;
  long w, cal = 0;
  int selected_from;
  start_run();
  write_register(REG_OUTPUT_MODE, MODE_FINE);
  if (injection) {
    cal = program_at;
    program_at += 8;
  }
  w = write_pixel_pair(3, 0, FINE, FINE);
  if (injection) {
    /* Analog, and no pixel has inject_enable */
    put_symbol(cal, 7, CHIP << 6);
    put_symbol(cal + 4, 0, (unsigned)(w + 2 - (cal + 4)));
  }
  selected_from = injection ? 4 : 3;
  for (int k = 2; k <= 4; k++) trigger(w + k + LATENCY, 10);
  run_symbols();

  pulse(3, 0, w + 2, 6, w + 3, 0);
  pulse(3, 1, w + 3, 6, w + 4, 0);
  pulse(3, 0, w + 4, 6, w + 5, 0);

  start_events(1400);
  for (int k = 2; k <= 4; k++) {
    int selected = k >= selected_from;
    if (fault == ENABLE_EARLY && k == 2) selected = 1;
    if (fault == ENABLE_INJECTION_IGNORED && k == 3) selected = 1;
    event_header(&items[k - 2], w + k + LATENCY, 10, MODE_FINE);
    add_hit(&items[k - 2], 3, k == 3 ? 1 : 0, 1, 0, selected ? 6 : -1);
  }
  send_events(items, 3);
  return finish("fine_enable write", enable_name[fault]);
}

static void expect_run(int errors, int clean, const char *scenario, const char *fault) {
  char what[160];
  snprintf(what, sizeof(what), "%s, fault '%s': %d errors", scenario, fault, errors);
  expect(clean ? errors == 0 : errors > 0, what);
}

int main(void) {
  for (int fault = 0; fault < CYCLES_COUNT; fault++)
    expect_run(run_cycles(fault), fault <= CYCLES_FINE_OFF, "rise at every cycle",
               cycles_name[fault]);
  for (int fault = 0; fault < PULSES_COUNT; fault++)
    expect_run(run_pulses(fault), fault == PULSES_CLEAN, "pulses", pulses_name[fault]);
  for (int fault = 0; fault < REGION_COUNT; fault++)
    expect_run(run_region(fault), fault == REGION_CLEAN, "region", region_name[fault]);
  for (int window = 2; window <= 4; window++) {
    for (int fault = 0; fault < WINDOW_COUNT; fault++) {
      if (fault == WINDOW_SECOND_VALUE && window < 3) continue;
      expect_run(run_window(window, fault), fault == WINDOW_CLEAN, "window", window_name[fault]);
    }
  }
  for (int variant = 0; variant < 3; variant++) {
    /* Two cycles late, every hit is sampled in the crossing it rose in */
    for (int fault = 0; fault < LATE_COUNT; fault++) {
      if (fault == LATE_WRONG_EDGE && variant == 0) continue;
      expect_run(run_late(variant, fault), fault == LATE_CLEAN, "late strobe", late_name[fault]);
    }
  }
  for (int fault = 0; fault < INJECT_COUNT; fault++)
    expect_run(run_injection(fault), fault == INJECT_CLEAN, "injection", inject_name[fault]);
  for (int fault = 0; fault < ENABLE_COUNT; fault++)
    expect_run(run_enable(fault), fault == ENABLE_CLEAN || fault == ENABLE_INJECTION,
               "fine_enable write", enable_name[fault]);
  if (failures == 0) {
    printf("TEST PASSED\n");
    return 0;
  }
  printf("TEST FAILED\n");
  return 1;
}
