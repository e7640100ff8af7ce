/* Unit tests of the reference model and scoreboard through the testbench interface */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../nd_model.h"
#include "../nd_model_priv.h"
#include "nd_test_encoder.h"

enum { ROWS = 16, COLS = 16, CHIP = 2 };

static long failures;

static void expect(int condition, const char *what) {
  if (!condition) {
    failures++;
    printf("FAIL: %s\n", what);
  }
}

/* Frames of one lane, scrambled from reset */
static unsigned long long lane_state;

static void send_payload(unsigned sync, unsigned long long plain, long crossing) {
  nd_model_frame(0, sync, nd_scramble(&lane_state, plain), crossing);
}

static unsigned long long monitor(unsigned counter, unsigned value) {
  return (unsigned long long)ND_BLOCK_MONITOR << 56 | (unsigned long long)counter << 51 | value;
}

/* Monitor frames of counters 0 to LAST-1 on one lane, so that counter LAST is due next, in a
   run whose triggers were all external and accepted */
static void send_monitor_lead(int lane, unsigned long long *state, unsigned last, long crossing,
                              unsigned triggers) {
  for (unsigned k = 0; k < last; k++) {
    unsigned value = k == 1 || k == 2 ? triggers : 0;
    nd_model_frame(lane, ND_SYNC_CONTROL, nd_scramble(state, monitor(k, value)), crossing + k);
  }
}

static int compare_record(const void *a, const void *b) {
  const record_t *x = a, *y = b;
  if (x->column != y->column) return x->column - y->column;
  if (x->quarter_row != y->quarter_row) return x->quarter_row - y->quarter_row;
  return x->half - y->half;
}

static void send_stream(unsigned number, test_item_t *items, int count, long crossing) {
  unsigned long long payloads[256];
  for (int i = 0; i < count; i++) {
    qsort(items[i].records, (size_t)items[i].record_count, sizeof(record_t), compare_record);
  }
  long total = stream_payloads(&items[0].mode, number, items, count, payloads);
  for (long k = 0; k < total; k++) send_payload(ND_SYNC_DATA, payloads[k], crossing + k);
}

static void symbol(long crossing, unsigned code, unsigned data) {
  nd_model_symbol(crossing, nd_model_make_symbol(code, data));
}

static void hit(int row, int col, long from, long to) {
  nd_model_disc(from, row * COLS + col, 1);
  nd_model_disc(to, row * COLS + col, 0);
}

static void event_header(test_item_t *item, unsigned ext_tag, unsigned bcid, unsigned l1id) {
  memset(item, 0, sizeof(*item));
  item->mode.bcid_enable = 1;
  item->mode.l1id_enable = 1;
  item->ext_tag = ext_tag;
  item->bcid = bcid;
  item->l1id = l1id;
}

static void add_hit(test_item_t *item, int row, int col, unsigned tot) {
  record_t *record = NULL;
  int column = col / 8, quarter_row = row / 4, half = (col % 8) / 4;
  for (int r = 0; r < item->record_count; r++) {
    record_t *candidate = &item->records[r];
    if (candidate->column == column && candidate->quarter_row == quarter_row &&
        candidate->half == half)
      record = candidate;
  }
  if (record == NULL) {
    record = &item->records[item->record_count++];
    record->column = column;
    record->quarter_row = quarter_row;
    record->half = half;
  }
  record->map |= 1u << ((row % 4) * 4 + col % 4);
  record->tot[(row % 4) * 4 + col % 4] = tot;
}

/* Faults planted in what the chip is made to send */
enum {
  FAULT_NONE,
  FAULT_TOT,
  FAULT_MISSING_HIT,
  FAULT_EXTRA_HIT,
  FAULT_BCID,
  FAULT_MISSING_EVENT,
  FAULT_READBACK,
  FAULT_LOST_HIT_SENT,
  FAULT_STORED_HIT_DROPPED,
  FAULT_BAD_REJECTION,
  FAULT_STRAY_MARKER,
  FAULT_COUNT
};

static const char *const fault_name[FAULT_COUNT] = {
    "none", "wrong ToT", "missing hit", "extra hit", "wrong BCID", "missing event",
    "wrong readback", "hit of a full region sent", "stored hit dropped", "rejection with the table empty",
    "marker with no trigger left"};

/*
 * Triggers at minimum settings: L = 500, W = 1, BCR at crossing 8.
 * Region (0,0) gets leading edges in nine crossings in a row, so the ninth is lost.
 */
static int run_scenario(int fault) {
  test_item_t items[8];
  int errors;
  lane_state = (1ULL << 58) - 1;
  nd_model_init(ROWS, COLS, CHIP);
  nd_model_option("free_service_positions", 1);

  for (long s = 4; s < 1400; s += 4) {
    if (s == 8) {
      symbol(s, 2, 0);
    } else if (s == 604) {
      symbol(s, 1, 0x9 << 5 | 5);
    } else if (s == 804) {
      symbol(s, 1, 0x8 << 5 | 6);
    } else if (s == 1004) {
      symbol(s, 1, 0x8 << 5 | 7);
    } else if (s == 1012) {
      symbol(s, 1, 0x8 << 5 | 8);
    } else if (s == 1200) {
      symbol(s, 6, CHIP << 6 | 0);
    } else if (s == 1204) {
      symbol(s, 0, 1 << 7);
    } else if (s == 1208) {
      nd_model_symbol(s, nd_model_make_symbol(4, 0) ^ 1);
    } else if (s == 1212) {
      symbol(s, 6, 0 << 6 | 1 << 5 | (0x54 >> 2));
    } else if (s == 1216) {
      symbol(s, 0, (0x54 & 3) << 7);
    } else {
      symbol(s, 4, 0);
    }
  }

  /* Hits */
  hit(5, 10, 100, 103);
  hit(6, 3, 100, 130);
  hit(0, 0, 300, 301);
  for (int k = 0; k < 9; k++) hit(8 + (k % 2), 8 + (k / 2) % 2, 500 + k, 501 + k);
  hit(9, 9, 520, 522);

  /* Events: t = 600 and 603, then 800, then 1000 and 1008 (region edges at 500 and 508) */
  event_header(&items[0], 5 << 2 | 3, 600 - 8, 0);
  add_hit(&items[0], 5, 10, fault == FAULT_TOT ? 4 : 3);
  if (fault != FAULT_MISSING_HIT) add_hit(&items[0], 6, 3, 15);
  if (fault == FAULT_EXTRA_HIT) add_hit(&items[0], 7, 3, 2);
  event_header(&items[1], 5 << 2 | 0, fault == FAULT_BCID ? 0 : 603 - 8, 1);
  send_stream(0, items, fault == FAULT_MISSING_EVENT ? 1 : 2, 700);

  event_header(&items[0], 6 << 2 | 3, 800 - 8, 2);
  add_hit(&items[0], 0, 0, 1);
  send_stream(1, items, 1, 900);

  event_header(&items[0], 7 << 2 | 3, 1000 - 8, 3);
  if (fault != FAULT_STORED_HIT_DROPPED) add_hit(&items[0], 8, 8, 1);
  if (fault == FAULT_BAD_REJECTION) {
    memset(&items[0], 0, sizeof(items[0]));
    items[0].is_marker = 1;
    items[0].mode.bcid_enable = items[0].mode.l1id_enable = 1;
    items[0].first_l1id = 3;
    items[0].count = 1;
  }
  send_stream(2, items, 1, 1050);

  /* Crossing 508 is the ninth edge of region (4,4), so it is lost */
  event_header(&items[0], 8 << 2 | 3, 1008 - 8, 4);
  if (fault == FAULT_LOST_HIT_SENT) add_hit(&items[0], 8, 8, 1);
  send_stream(3, items, 1, 1150);
  if (fault == FAULT_STRAY_MARKER) {
    memset(&items[0], 0, sizeof(items[0]));
    items[0].is_marker = 1;
    items[0].mode.bcid_enable = items[0].mode.l1id_enable = 1;
    items[0].first_l1id = 9;
    items[0].count = 1;
    send_stream(4, items, 1, 1190);
  }

  /* Readback of TRIG_LATENCY, then BAD_CHECK low half, chosen after the reads */
  send_payload(ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_IDLE << 56, 1249);
  send_payload(ND_SYNC_CONTROL,
               (unsigned long long)ND_BLOCK_READBACK << 56 | 0ULL << 52 | 1ULL << 32 |
                   (fault == FAULT_READBACK ? 499 : 500),
               1250);
  send_payload(ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_READBACK << 56 | 0x54ULL << 32 | 1,
               1260);
  send_payload(ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_IDLE << 56, 1261);

  errors = nd_model_finish();
  printf("scenario with fault '%s': %d errors, %ld checks\n", fault_name[fault], errors,
         nd_model_checks());
  return errors;
}

/*
 * Readback order over two lanes: lane 1 chooses its service frame before lane 0
 * does, but lane 0's is taken first. Reads of TRIG_LATENCY (500) and
 * TRIG_WINDOW (0) are queued, so lane 1 carries TRIG_LATENCY. An OUTPUT_MODE
 * write at crossing 40 sets two lanes, and the event of a trigger at crossing
 * 20 goes out as a two-lane stream at crossing 150, so lane 1 carries data from
 * then on. Without that stream lane 1 carries no data and may send no readback.
 */
enum { ORDER_CLEAN, ORDER_BY_TAKE, ORDER_DROP_COUNT, ORDER_ONE_LANE, ORDER_COUNT };

static const char *const order_name[ORDER_COUNT] = {
    "none", "readbacks in take order", "drop counted with none dropped",
    "readback on a lane that carries no data"};

static void queue_write(unsigned *symbols, int *count, unsigned address, unsigned value);

static int run_readback_order(int fault) {
  unsigned long long state[2] = {(1ULL << 58) - 1, (1ULL << 58) - 1};
  unsigned long long idle = (unsigned long long)ND_BLOCK_IDLE << 56;
  unsigned long long latency = (unsigned long long)ND_BLOCK_READBACK << 56 | 1ULL << 32 | 500;
  unsigned long long window = (unsigned long long)ND_BLOCK_READBACK << 56 | 2ULL << 32;
  unsigned long long dropped = (unsigned long long)ND_BLOCK_MONITOR << 56 | 19ULL << 51 | 1;
  unsigned long long payloads[8];
  unsigned symbols[4];
  int count = 0, errors;
  test_item_t item;
  nd_model_init(ROWS, COLS, CHIP);
  nd_model_option("free_service_positions", 1);

  queue_write(symbols, &count, 0x04, fault == ORDER_ONE_LANE ? 0x0060 : 0x00E0);
  for (long s = 4; s < 400; s += 4) {
    if (s == 24) {
      symbol(s, 1, 0x8 << 5 | 5);
    } else if (s >= 40 && s <= 48) {
      nd_model_symbol(s, symbols[(s - 40) / 4]);
    } else if (s == 100 || s == 108) {
      symbol(s, 6, CHIP << 6);
    } else if (s == 104) {
      symbol(s, 0, 1 << 7);
    } else if (s == 112) {
      symbol(s, 0, 2 << 7);
    } else {
      symbol(s, 4, 0);
    }
  }

  /* The event, BCID counted from the first strobe at crossing 4 */
  event_header(&item, 5 << 2 | 3, 20 - 4, 0);
  item.mode.lanes = fault == ORDER_ONE_LANE ? 0 : 1;
  count = (int)stream_payloads(&item.mode, 0, &item, 1, payloads);
  for (int k = 0; k < count; k++) {
    int lane = fault == ORDER_ONE_LANE ? 0 : k % 2;
    nd_model_frame(lane, ND_SYNC_DATA, nd_scramble(&state[lane], payloads[k]), 150 + k);
  }

  /* Choices at the idle takes: lane 1 first, then lane 0 */
  nd_model_frame(1, ND_SYNC_CONTROL, nd_scramble(&state[1], idle), 200);
  nd_model_frame(0, ND_SYNC_CONTROL, nd_scramble(&state[0], idle), 201);
  nd_model_frame(0, ND_SYNC_CONTROL,
                 nd_scramble(&state[0], fault == ORDER_BY_TAKE ? latency : window), 202);
  nd_model_frame(1, ND_SYNC_CONTROL,
                 nd_scramble(&state[1], fault == ORDER_BY_TAKE ? window : latency), 203);
  if (fault == ORDER_DROP_COUNT) {
    send_monitor_lead(1, &state[1], 19, 280, 1);
    nd_model_frame(1, ND_SYNC_CONTROL, nd_scramble(&state[1], dropped), 300);
  }
  nd_model_frame(0, ND_SYNC_CONTROL, nd_scramble(&state[0], idle), 390);

  errors = nd_model_finish();
  printf("readback order with fault '%s': %d errors, %ld checks\n", order_name[fault], errors,
         nd_model_checks());
  return errors;
}

/*
 * Matrix readback order on one lane. Commands, in order: core counter reads of
 * core (column 0, row 0), stored then lost, reads of TRIG_LATENCY and
 * TRIG_WINDOW, then a stored read of core (column 1, row 0). The clean order
 * lets the register reads and core 1 overtake core 0. With a resync, core 0's
 * lost read may go unanswered.
 */
enum {
  MATRIX_CLEAN,
  MATRIX_RESYNC_CLEAN,
  MATRIX_ONE_CORE_SWAPPED,
  MATRIX_REGISTERS_SWAPPED,
  MATRIX_BEFORE_COMMAND,
  MATRIX_UNANSWERED,
  MATRIX_COUNT
};

static const char *const matrix_name[MATRIX_COUNT] = {
    "none", "read lost in a resync", "reads of one core swapped", "register reads swapped",
    "readback before its read", "read lost with no resync"};

static void queue_symbol(unsigned *symbols, int *count, unsigned code, unsigned data) {
  symbols[(*count)++] = nd_model_make_symbol(code, data);
}

static void queue_write(unsigned *symbols, int *count, unsigned address, unsigned value) {
  queue_symbol(symbols, count, 5, CHIP << 6 | address >> 2);
  queue_symbol(symbols, count, 0, (address & 3) << 7 | (value >> 9 & 0x7F));
  queue_symbol(symbols, count, 0, value & 0x1FF);
}

static void queue_read(unsigned *symbols, int *count, unsigned address) {
  queue_symbol(symbols, count, 6, CHIP << 6 | address >> 2);
  queue_symbol(symbols, count, 0, (address & 3) << 7);
}

static unsigned long long readback(unsigned source, unsigned address, unsigned data) {
  return (unsigned long long)ND_BLOCK_READBACK << 56 | (unsigned long long)source << 52 |
         (unsigned long long)address << 32 | data;
}

static int run_matrix_order(int fault) {
  unsigned symbols[64];
  int count = 0;
  unsigned long long frames[8];
  int frame_count = 0;
  unsigned long long core0_stored = readback(2, 0x000, 0), core0_lost = readback(3, 0x000, 0);
  unsigned long long core1_stored = readback(2, 0x040, 0);
  unsigned long long latency = readback(0, 0x01, 500), window = readback(0, 0x02, 0);
  int errors;
  lane_state = (1ULL << 58) - 1;
  nd_model_init(ROWS, COLS, CHIP);
  nd_model_option("free_service_positions", 1);

  queue_write(symbols, &count, 0x14, 0x000);
  queue_write(symbols, &count, 0x15, 0);
  queue_write(symbols, &count, 0x15, 1);
  queue_read(symbols, &count, 0x01);
  queue_read(symbols, &count, 0x02);
  queue_write(symbols, &count, 0x14, 0x001);
  queue_write(symbols, &count, 0x15, 0);
  if (fault == MATRIX_RESYNC_CLEAN) {
    queue_write(symbols, &count, 0x09, 0xFFFE);
    queue_write(symbols, &count, 0x09, 0xFFFF);
  }

  /* Commands from crossing 100, done by crossing 100 + 4 * 28 */
  for (long s = 4, next = 0; s < 500; s += 4) {
    if (s >= 100 && next < count) {
      nd_model_symbol(s, symbols[next++]);
    } else {
      symbol(s, 4, 0);
    }
  }
  if (fault == MATRIX_BEFORE_COMMAND) {
    send_payload(ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_IDLE << 56, 110);
    send_payload(ND_SYNC_CONTROL, core1_stored, 111);
  }

  /* Readbacks after every command, each chosen at the take before it */
  if (fault == MATRIX_REGISTERS_SWAPPED) {
    frames[frame_count++] = window;
    frames[frame_count++] = latency;
  } else {
    frames[frame_count++] = latency;
    frames[frame_count++] = window;
  }
  if (fault != MATRIX_BEFORE_COMMAND) frames[frame_count++] = core1_stored;
  if (fault == MATRIX_ONE_CORE_SWAPPED) {
    frames[frame_count++] = core0_lost;
    frames[frame_count++] = core0_stored;
  } else {
    frames[frame_count++] = core0_stored;
    if (fault != MATRIX_RESYNC_CLEAN && fault != MATRIX_UNANSWERED)
      frames[frame_count++] = core0_lost;
  }
  send_payload(ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_IDLE << 56, 300);
  for (int f = 0; f < frame_count; f++) send_payload(ND_SYNC_CONTROL, frames[f], 301 + f);
  send_payload(ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_IDLE << 56, 490);

  errors = nd_model_finish();
  printf("matrix readback order with fault '%s': %d errors, %ld checks\n", matrix_name[fault],
         errors, nd_model_checks());
  return errors;
}

/*
 * Reads of one core that find its readback store full. Core (column 0, row 0)
 * gets five stored-counter reads while its column is held, so the first four
 * wait in its store and the fifth is dropped there. The four come back after
 * the fifth read, and a monitor frame then shows READBACK_DROPPED.
 */
enum { STORE_CLEAN, STORE_NOT_COUNTED, STORE_NOT_FULL, STORE_COUNT };

static const char *const store_name[STORE_COUNT] = {
    "none", "store drop not counted", "read lost with the store not full"};

static int run_core_store(int fault) {
  unsigned symbols[64];
  int count = 0;
  int reads = fault == STORE_NOT_FULL ? 4 : 5;
  unsigned long long stored = readback(2, 0x000, 0);
  unsigned long long dropped = (unsigned long long)ND_BLOCK_MONITOR << 56 | 19ULL << 51 |
                               (fault == STORE_NOT_COUNTED ? 0 : 1);
  int errors;
  lane_state = (1ULL << 58) - 1;
  nd_model_init(ROWS, COLS, CHIP);
  nd_model_option("free_service_positions", 1);

  queue_write(symbols, &count, 0x14, 0x000);
  for (int r = 0; r < reads; r++) queue_write(symbols, &count, 0x15, 0);
  for (long s = 4, next = 0; s < 500; s += 4) {
    if (s >= 100 && next < count) {
      nd_model_symbol(s, symbols[next++]);
    } else {
      symbol(s, 4, 0);
    }
  }

  send_payload(ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_IDLE << 56, 279);
  send_monitor_lead(0, &lane_state, 19, 280, 0);
  send_payload(ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_IDLE << 56, 300);
  for (int f = 0; f < reads - 1; f++) send_payload(ND_SYNC_CONTROL, stored, 301 + f);
  send_payload(ND_SYNC_CONTROL, dropped, 300 + reads);
  send_payload(ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_IDLE << 56, 490);

  errors = nd_model_finish();
  printf("core readback store with fault '%s': %d errors, %ld checks\n", store_name[fault],
         errors, nd_model_checks());
  return errors;
}

/*
 * A token upset in core column 1 at crossing 590, with RESYNC_BOUND 4. The event
 * of the trigger at 600 carries a column-timeout token for column 1, the one at
 * 800 none. COLUMN_TIMEOUTS and COLUMN_RESYNCS are read at 1000 and must both
 * be 1.
 */
enum {
  UPSET_CLEAN,
  UPSET_NO_TOKEN,
  UPSET_OTHER_COLUMN,
  UPSET_LATE_TOKEN,
  UPSET_TIMEOUT_COUNT,
  UPSET_RESYNC_COUNT,
  UPSET_COUNT
};

static const char *const upset_name[UPSET_COUNT] = {
    "none", "upset without a token", "token in another column", "token after the resync",
    "wrong COLUMN_TIMEOUTS", "wrong COLUMN_RESYNCS"};

static int run_upset(int fault) {
  test_item_t items[2];
  unsigned timeouts = fault == UPSET_LATE_TOKEN ? 2 : fault == UPSET_NO_TOKEN ? 0 : 1;
  unsigned resyncs = fault == UPSET_NO_TOKEN || fault == UPSET_RESYNC_COUNT ? 0 : 1;
  int errors;
  lane_state = (1ULL << 58) - 1;
  nd_model_init(ROWS, COLS, CHIP);
  nd_model_option("free_service_positions", 1);
  nd_model_option("exact_counters", 1);
  if (fault == UPSET_TIMEOUT_COUNT) timeouts = 2;

  for (long s = 4; s < 1200; s += 4) {
    if (s == 8) {
      symbol(s, 2, 0);
    } else if (s == 20) {
      symbol(s, 5, CHIP << 6 | 0x08 >> 2);
    } else if (s == 24) {
      symbol(s, 0, (0x08 & 3) << 7);
    } else if (s == 28) {
      symbol(s, 0, 4);
    } else if (s == 604) {
      symbol(s, 1, 0x8 << 5 | 5);
    } else if (s == 804) {
      symbol(s, 1, 0x8 << 5 | 6);
    } else if (s == 1000 || s == 1008) {
      symbol(s, 6, CHIP << 6 | 0x4C >> 2);
    } else if (s == 1004) {
      symbol(s, 0, (0x4C & 3) << 7);
    } else if (s == 1012) {
      symbol(s, 0, (0x4E & 3) << 7);
    } else {
      symbol(s, 4, 0);
    }
  }
  nd_model_upset(590, 1);

  event_header(&items[0], 5 << 2 | 3, 600 - 8, 0);
  if (fault != UPSET_NO_TOKEN) {
    items[0].timeout_column[0] = fault == UPSET_OTHER_COLUMN ? 0 : 1;
    items[0].timeout_count = 1;
  }
  send_stream(0, items, 1, 700);
  event_header(&items[1], 6 << 2 | 3, 800 - 8, 1);
  if (fault == UPSET_LATE_TOKEN) {
    items[1].timeout_column[0] = 1;
    items[1].timeout_count = 1;
  }
  send_stream(1, &items[1], 1, 900);

  send_payload(ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_IDLE << 56, 1020);
  send_payload(ND_SYNC_CONTROL, readback(0, 0x4C, timeouts), 1021);
  send_payload(ND_SYNC_CONTROL, readback(0, 0x4E, resyncs), 1022);
  send_payload(ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_IDLE << 56, 1190);

  errors = nd_model_finish();
  printf("token upset with fault '%s': %d errors, %ld checks\n", upset_name[fault], errors,
         nd_model_checks());
  return errors;
}

/*
 * Region (4,4) with eight slots held for readout. TRIG_LATENCY is 20 and
 * TRIG_WINDOW 3 (W = 4), so tags close 10 crossings after their trigger. The
 * triggers at 1600 and 1608 select four groups each, and their events leave
 * at 1640 and 1650. Until the second tag closes at 1618 all eight slots are
 * surely held, so the edge at 1608 (trigger 1628) is lost. At 1630 and 1632
 * pixel (9,9) rises twice (triggers 1652 and 1653), while the slots may or
 * may not have been read out, so either edge may be lost. Both events show
 * one hit: with ToTs 1 and 3 it tells which edge was kept, with ToTs 1 and 1
 * only that one was lost, and the lost counter of core (1,1) must count it
 * either way. The edge at 1645 (trigger 1665) comes after the first event has
 * left, when at most six slots can be held, so it must be stored. The faults
 * that send the edge at 1608, or neither edge of (9,9) in the second event,
 * count the hits as a chip that sent those events would, so that only the
 * slot rule or the other event can catch them.
 */
enum {
  OPEN_TOT_KEPT,
  OPEN_TOT_SECOND_KEPT,
  OPEN_TIE,
  OPEN_FREE_EDGE_MISSING,
  OPEN_HELD_EDGE_SEEN,
  OPEN_TIE_LOST_READ,
  OPEN_TIE_STORED_READ,
  OPEN_WRONG_TOT,
  OPEN_SECOND_EVENT_EMPTY,
  OPEN_COUNT
};

static const char *const open_name[OPEN_COUNT] = {
    "none, ToT tells the kept edge", "none, the second edge kept", "none, edges of one ToT",
    "edge missing after the readout",
    "edge seen with eight slots held", "lost counter without the tied loss",
    "stored counter with both tied edges", "hit with the ToT of neither edge",
    "tied edges absent from the second event"};

static int run_open_region(int fault) {
  unsigned symbols[64];
  int count = 0, setup;
  int tie = fault == OPEN_TIE || fault == OPEN_TIE_LOST_READ || fault == OPEN_TIE_STORED_READ ||
            fault == OPEN_SECOND_EVENT_EMPTY;
  int second_tot = tie ? 1 : 3;
  int kept_tot = fault == OPEN_WRONG_TOT ? 2 : fault == OPEN_TOT_SECOND_KEPT ? 3 : 1;
  unsigned stored = fault == OPEN_TIE_STORED_READ || fault == OPEN_HELD_EDGE_SEEN ? 11 : 10;
  unsigned lost = fault == OPEN_TIE_LOST_READ || fault == OPEN_HELD_EDGE_SEEN ? 1 : 2;
  test_item_t item;
  int errors;
  if (fault == OPEN_SECOND_EVENT_EMPTY) {
    stored = 9;
    lost = 3;
  }
  lane_state = (1ULL << 58) - 1;
  nd_model_init(ROWS, COLS, CHIP);
  nd_model_option("free_service_positions", 1);

  queue_write(symbols, &count, 0x01, 20);
  queue_write(symbols, &count, 0x02, 3);
  setup = count;
  queue_write(symbols, &count, 0x14, 0x041);
  queue_write(symbols, &count, 0x15, 0);
  queue_write(symbols, &count, 0x15, 1);
  for (long s = 4, next = 0; s < 2200; s += 4) {
    if (s == 8) {
      symbol(s, 2, 0);
    } else if (s == 1604) {
      symbol(s, 1, 0x8 << 5 | 5);
    } else if (s == 1612) {
      symbol(s, 1, 0x8 << 5 | 6);
    } else if (s == 1632) {
      symbol(s, 1, 0x8 << 5 | 7);
    } else if (s == 1656) {
      symbol(s, 1, 0xC << 5 | 8);
    } else if (s == 1668) {
      symbol(s, 1, 0x4 << 5 | 9);
    } else if ((s >= 20 && next < setup) || (s >= 2000 && next < count)) {
      nd_model_symbol(s, symbols[next++]);
    } else {
      symbol(s, 4, 0);
    }
  }

  /* Held groups, then the edges that meet them */
  for (int k = 0; k < 4; k++) hit(8 + k / 2, 8 + k % 2, 1577 + k, 1578 + k);
  for (int k = 0; k < 4; k++) hit(8 + k / 2, 8 + k % 2, 1585 + k, 1586 + k);
  hit(9, 8, 1608, 1609);
  hit(9, 9, 1630, 1631);
  hit(9, 9, 1632, 1632 + second_tot);
  hit(8, 9, 1645, 1646);

  event_header(&item, 5 << 2 | 3, 1600 - 8, 0);
  for (int k = 0; k < 4; k++) add_hit(&item, 8 + k / 2, 8 + k % 2, 1);
  send_stream(0, &item, 1, 1640);
  event_header(&item, 6 << 2 | 3, 1608 - 8, 1);
  for (int k = 0; k < 4; k++) add_hit(&item, 8 + k / 2, 8 + k % 2, 1);
  send_stream(1, &item, 1, 1650);
  event_header(&item, 7 << 2 | 3, 1628 - 8, 2);
  if (fault == OPEN_HELD_EDGE_SEEN) add_hit(&item, 9, 8, 1);
  send_stream(2, &item, 1, 1660);
  event_header(&item, 8 << 2 | 3, 1652 - 8, 3);
  add_hit(&item, 9, 9, kept_tot);
  send_stream(3, &item, 1, 1700);
  event_header(&item, 8 << 2 | 2, 1653 - 8, 4);
  if (fault != OPEN_SECOND_EVENT_EMPTY) add_hit(&item, 9, 9, kept_tot);
  send_stream(4, &item, 1, 1705);
  event_header(&item, 9 << 2 | 2, 1665 - 8, 5);
  if (fault != OPEN_FREE_EDGE_MISSING) add_hit(&item, 8, 9, 1);
  send_stream(5, &item, 1, 1710);

  send_payload(ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_IDLE << 56, 2060);
  send_payload(ND_SYNC_CONTROL, readback(2, 0x041, stored), 2061);
  send_payload(ND_SYNC_CONTROL, readback(3, 0x041, lost), 2062);
  send_payload(ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_IDLE << 56, 2190);

  errors = nd_model_finish();
  printf("region that may have been full with fault '%s': %d errors, %ld checks\n",
         open_name[fault], errors, nd_model_checks());
  return errors;
}

/*
 * A lost token in core column 1 holds the slots of its region past the events.
 * TRIG_LATENCY is 20, TRIG_WINDOW 3 (W = 4), BUILD_TIMEOUT 240 and RESYNC_BOUND
 * 4, so a slot is decided 29 crossings after its own. Region (4,4) takes four
 * groups in the window of the trigger at 1600 and three in that of the trigger
 * at 1608, and both events time out on column 1. A group at 1700 that no
 * trigger selects is freed at 1729. A probe at 1750, after both events have
 * left and before the on-time event of 1800 has, must find the eighth slot
 * free, so HITS_LOST is 0 when read at 2000. This needs the settings written
 * at the start to count as applied at once, although events time out later.
 * With a fourth group in the second window all eight slots may still be held,
 * and the model must refuse an exact HITS_LOST.
 */
enum { HELD_CLEAN, HELD_LOST_READ, HELD_REGION_FULL, HELD_COUNT };

static const char *const held_name[HELD_COUNT] = {"none", "wrong HITS_LOST",
                                                  "region possibly full at the probe"};

static int run_held_slots(int fault) {
  unsigned symbols[64];
  int count = 0, setup;
  int second = fault == HELD_REGION_FULL ? 4 : 3;
  test_item_t items[3];
  int errors;
  lane_state = (1ULL << 58) - 1;
  nd_model_init(ROWS, COLS, CHIP);
  nd_model_option("free_service_positions", 1);
  nd_model_option("exact_counters", 1);

  queue_write(symbols, &count, 0x01, 20);
  queue_write(symbols, &count, 0x02, 3);
  queue_write(symbols, &count, 0x07, 240);
  queue_write(symbols, &count, 0x08, 4);
  setup = count;
  queue_read(symbols, &count, 0x4A);
  queue_read(symbols, &count, 0x4B);
  for (long s = 4, next = 0; s < 2200; s += 4) {
    if (s == 8) {
      symbol(s, 2, 0);
    } else if (s == 1604) {
      symbol(s, 1, 0x8 << 5 | 5);
    } else if (s == 1612) {
      symbol(s, 1, 0x8 << 5 | 6);
    } else if (s == 1804) {
      symbol(s, 1, 0x8 << 5 | 7);
    } else if ((s >= 20 && next < setup) || (s >= 2000 && next < count)) {
      nd_model_symbol(s, symbols[next++]);
    } else {
      symbol(s, 4, 0);
    }
  }

  /* Groups of region (4,4), then the probe */
  for (int k = 0; k < 4; k++) hit(8 + k / 2, 8 + k % 2, 1577 + k, 1578 + k);
  for (int k = 0; k < second; k++) hit(8 + k / 2, 8 + k % 2, 1585 + k, 1586 + k);
  hit(8, 8, 1700, 1701);
  hit(9, 9, 1750, 1751);
  nd_model_upset(1560, 1);

  event_header(&items[0], 5 << 2 | 3, 1600 - 8, 0);
  items[0].timeout_column[0] = 1;
  items[0].timeout_count = 1;
  send_stream(0, &items[0], 1, 1640);
  event_header(&items[1], 6 << 2 | 3, 1608 - 8, 1);
  items[1].timeout_column[0] = 1;
  items[1].timeout_count = 1;
  send_stream(1, &items[1], 1, 1650);
  event_header(&items[2], 7 << 2 | 3, 1800 - 8, 2);
  send_stream(2, &items[2], 1, 1900);

  send_payload(ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_IDLE << 56, 2060);
  send_payload(ND_SYNC_CONTROL, readback(0, 0x4A, fault == HELD_LOST_READ ? 1 : 0), 2061);
  send_payload(ND_SYNC_CONTROL, readback(0, 0x4B, 0), 2062);
  send_payload(ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_IDLE << 56, 2190);

  errors = nd_model_finish();
  printf("held slots with fault '%s': %d errors, %ld checks\n", held_name[fault], errors,
         nd_model_checks());
  return errors;
}

/*
 * Column 1 is disabled by a write whose last symbol is in crossing 548 and enabled
 * again at 640, at the reset latency of 500 and W = 1. The slot of hit A (crossing
 * 100) is still waiting at the disable, so it is decided as usual at 606 and matched
 * for the trigger at 600, whose event skips column 1. The resync of the enable drops
 * it, so HITS_DROPPED and the dropped counter of core (1, 0) read 1 and core (0, 0)
 * reads 0. The slot of hit B (crossing 156) is still waiting at both resyncs and must
 * be sent for the trigger at 656. A pixel read and a core counter read of column 1
 * while it is off are never answered and count READBACK_DROPPED.
 */
enum {
  DROPS_CLEAN,
  DROPS_NOT_COUNTED,
  DROPS_CORE_TOO_MANY,
  DROPS_QUIET_CORE,
  DROPS_WAITING_DROPPED,
  DROPS_DISABLED_ANSWERED,
  DROPS_DISABLED_NOT_COUNTED,
  DROPS_MONITOR_FRAME,
  DROPS_ROTATION,
  DROPS_CORE_UNREAD,
  DROPS_COUNT
};

static const char *const drops_name[DROPS_COUNT] = {
    "none", "HITS_DROPPED not counted", "core counts more than its column dropped",
    "core with nothing dropped counts", "waiting slot dropped by the resync",
    "read of a disabled column answered", "read of a disabled column not counted",
    "wrong HITS_DROPPED in a monitor frame", "counter 20 left out of the rotation",
    "a core's dropped counter not read"};

static void send_at(long crossing, unsigned *symbols, int count) {
  for (int i = 0; i < count; i++) nd_model_symbol(crossing + 4 * i, symbols[i]);
}

static int run_drops(int fault) {
  unsigned symbols[16];
  int count;
  test_item_t items[2];
  int errors;
  lane_state = (1ULL << 58) - 1;
  nd_model_init(ROWS, COLS, CHIP);
  nd_model_option("free_service_positions", 1);
  nd_model_option("settled_drops", 1);

  for (long s = 4; s < 1200; s += 4) {
    count = 0;
    if (s == 8) {
      symbol(s, 2, 0);
    } else if (s == 540) {
      queue_write(symbols, &count, 0x09, 0xFFFD);
    } else if (s == 552) {
      queue_write(symbols, &count, 0x10, 0);
      queue_write(symbols, &count, 0x11, 4);
      queue_write(symbols, &count, 0x13, 0);
      queue_write(symbols, &count, 0x14, 0x001);
    } else if (s == 604) {
      symbol(s, 1, 0x8 << 5 | 5);
    } else if (s == 608) {
      queue_write(symbols, &count, 0x15, 2);
    } else if (s == 632) {
      queue_write(symbols, &count, 0x09, 0xFFFF);
    } else if (s == 660) {
      symbol(s, 1, 0x8 << 5 | 6);
    } else if (s == 900) {
      queue_write(symbols, &count, 0x15, 2);
      queue_write(symbols, &count, 0x14, 0x000);
      queue_write(symbols, &count, 0x15, 2);
      queue_read(symbols, &count, 0x68);
      queue_read(symbols, &count, 0x62);
      queue_write(symbols, &count, 0x14, 0x040);
      queue_write(symbols, &count, 0x15, 2);
      if (fault != DROPS_CORE_UNREAD) {
        queue_write(symbols, &count, 0x14, 0x041);
        queue_write(symbols, &count, 0x15, 2);
      }
    } else if ((s > 540 && s < 552) || (s > 552 && s < 600) || (s > 608 && s < 620) ||
               (s > 632 && s < 644) || (s > 900 && s < 1000)) {
      continue;
    } else {
      symbol(s, 4, 0);
    }
    if (count) send_at(s, symbols, count);
  }
  hit(0, 8, 100, 101);
  hit(1, 9, 156, 157);

  event_header(&items[0], 5 << 2 | 3, 600 - 8, 0);
  send_stream(0, &items[0], 1, 700);
  event_header(&items[1], 6 << 2 | 3, 656 - 8, 1);
  if (fault != DROPS_WAITING_DROPPED) add_hit(&items[1], 1, 9, 1);
  send_stream(1, &items[1], 1, 720);

  send_monitor_lead(0, &lane_state, 19, 780, 2);
  send_payload(ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_IDLE << 56, 800);
  if (fault == DROPS_DISABLED_ANSWERED) send_payload(ND_SYNC_CONTROL, readback(1, 0x004, 0), 801);
  send_payload(ND_SYNC_CONTROL, monitor(19, fault == DROPS_DISABLED_NOT_COUNTED ? 1 : 2), 802);
  send_payload(ND_SYNC_CONTROL,
               fault == DROPS_ROTATION ? monitor(0, 0)
                                       : monitor(20, fault == DROPS_MONITOR_FRAME ? 0 : 1),
               803);
  send_payload(ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_IDLE << 56, 1010);
  send_payload(ND_SYNC_CONTROL, readback(4, 0x040, fault == DROPS_CORE_TOO_MANY ? 2 : 1), 1011);
  send_payload(ND_SYNC_CONTROL, readback(4, 0x000, fault == DROPS_QUIET_CORE ? 1 : 0), 1012);
  send_payload(ND_SYNC_CONTROL, readback(0, 0x68, fault == DROPS_NOT_COUNTED ? 0 : 1), 1013);
  send_payload(ND_SYNC_CONTROL, readback(0, 0x62, 0), 1014);
  send_payload(ND_SYNC_CONTROL, readback(4, 0x001, 0), 1015);
  if (fault != DROPS_CORE_UNREAD) send_payload(ND_SYNC_CONTROL, readback(4, 0x041, 0), 1016);
  send_payload(ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_IDLE << 56, 1190);

  errors = nd_model_finish();
  printf("dropped hits with fault '%s': %d errors, %ld checks\n", drops_name[fault], errors,
         nd_model_checks());
  return errors;
}

/*
 * Reads outside the 16 x 16 matrix: a pixel read of row 16 and a core counter
 * read of core column 2, between two counter reads of core (0, 0). Neither read
 * outside is answered, and READBACK_DROPPED counts both.
 */
enum { OUTSIDE_CLEAN, OUTSIDE_ANSWERED, OUTSIDE_NOT_COUNTED, OUTSIDE_COUNT };

static const char *const outside_name[OUTSIDE_COUNT] = {
    "none", "read outside the matrix answered", "read outside the matrix not counted"};

static int run_outside(int fault) {
  unsigned symbols[24];
  int count = 0;
  int errors;
  lane_state = (1ULL << 58) - 1;
  nd_model_init(ROWS, COLS, CHIP);
  nd_model_option("free_service_positions", 1);

  queue_write(symbols, &count, 0x15, 0);
  queue_write(symbols, &count, 0x10, 16);
  queue_write(symbols, &count, 0x13, 0);
  queue_write(symbols, &count, 0x14, 0x002);
  queue_write(symbols, &count, 0x15, 0);
  queue_write(symbols, &count, 0x14, 0x000);
  queue_write(symbols, &count, 0x15, 1);
  for (long s = 4; s < 100; s += 4) symbol(s, 4, 0);
  send_at(100, symbols, count);
  for (long s = 100 + 4L * count; s < 400; s += 4) symbol(s, 4, 0);

  send_payload(ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_IDLE << 56, 200);
  send_payload(ND_SYNC_CONTROL, readback(2, 0x000, 0), 201);
  if (fault == OUTSIDE_ANSWERED) send_payload(ND_SYNC_CONTROL, readback(1, 16 << 8, 0), 202);
  send_payload(ND_SYNC_CONTROL, readback(3, 0x000, 0), 203);
  send_monitor_lead(0, &lane_state, 19, 300, 0);
  send_payload(ND_SYNC_CONTROL, monitor(19, fault == OUTSIDE_NOT_COUNTED ? 1 : 2), 320);
  send_payload(ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_IDLE << 56, 390);

  errors = nd_model_finish();
  printf("reads outside the matrix with fault '%s': %d errors, %ld checks\n", outside_name[fault],
         errors, nd_model_checks());
  return errors;
}

/*
 * Monitor rotation across a reset in crossing 150, on two lanes. Lane 0 sends
 * counters 0 to 19, then lane 1 chooses counter 20 at its take of 140 and lane
 * 0 chooses counter 0 at its take of 142. Lane 1's frame of counter 20 is taken
 * in crossing 150 just before the reset, or is cut off by it. After the reset
 * the rotation starts from counter 0, chosen by lane 0 before lane 1 chooses
 * counter 1, though lane 1's frame is taken first.
 */
enum {
  ROTATION_CLEAN,
  ROTATION_CUT_CLEAN,
  ROTATION_SKIPPED,
  ROTATION_TWO_CUT,
  ROTATION_CONTINUED,
  ROTATION_COUNT
};

static const char *const rotation_name[ROTATION_COUNT] = {
    "none", "counter 20 cut off by the reset", "counter 20 never chosen",
    "two counters cut off on one lane", "rotation not started again at the reset"};

static int run_rotation(int fault) {
  unsigned long long state[2] = {(1ULL << 58) - 1, (1ULL << 58) - 1};
  unsigned long long idle = (unsigned long long)ND_BLOCK_IDLE << 56;
  int errors;
  nd_model_init(ROWS, COLS, CHIP);
  nd_model_option("free_service_positions", 1);

  for (long s = 4; s < 148; s += 4) symbol(s, 4, 0);
  nd_model_frame(0, ND_SYNC_CONTROL, nd_scramble(&state[0], idle), 100);
  nd_model_frame(1, ND_SYNC_CONTROL, nd_scramble(&state[1], idle), 101);
  send_monitor_lead(0, &state[0], 19, 102, 0);
  nd_model_frame(1, ND_SYNC_CONTROL, nd_scramble(&state[1], idle), 125);
  nd_model_frame(0, ND_SYNC_CONTROL, nd_scramble(&state[0], monitor(19, 0)), 130);
  nd_model_frame(1, ND_SYNC_CONTROL, nd_scramble(&state[1], idle), 140);
  nd_model_frame(0, ND_SYNC_CONTROL, nd_scramble(&state[0], idle), 142);
  nd_model_frame(0, ND_SYNC_CONTROL,
                 nd_scramble(&state[0], monitor(fault == ROTATION_TWO_CUT ? 1 : 0, 0)), 148);
  if (fault == ROTATION_CLEAN) {
    nd_model_frame(1, ND_SYNC_CONTROL, nd_scramble(&state[1], monitor(20, 0)), 150);
  } else if (fault == ROTATION_SKIPPED) {
    nd_model_frame(1, ND_SYNC_CONTROL, nd_scramble(&state[1], idle), 150);
  }

  nd_model_reset(150);
  nd_model_reset_release(160);
  state[0] = state[1] = (1ULL << 58) - 1;
  for (long s = 160; s < 300; s += 4) symbol(s, 4, 0);
  nd_model_frame(0, ND_SYNC_CONTROL, nd_scramble(&state[0], idle), 170);
  nd_model_frame(1, ND_SYNC_CONTROL, nd_scramble(&state[1], idle), 171);
  nd_model_frame(1, ND_SYNC_CONTROL,
                 nd_scramble(&state[1], monitor(fault == ROTATION_CONTINUED ? 2 : 1, 0)), 175);
  nd_model_frame(0, ND_SYNC_CONTROL,
                 nd_scramble(&state[0], monitor(fault == ROTATION_CONTINUED ? 1 : 0, 0)), 180);
  nd_model_frame(0, ND_SYNC_CONTROL, nd_scramble(&state[0], idle), 290);
  nd_model_frame(1, ND_SYNC_CONTROL, nd_scramble(&state[1], idle), 291);

  errors = nd_model_finish();
  printf("monitor rotation with fault '%s': %d errors, %ld checks\n", rotation_name[fault], errors,
         nd_model_checks());
  return errors;
}

/*
 * Apply crossings of the broadcast word. A mask write whose last symbol is at
 * crossing 144 goes into the word of 146, so the hit of 146 is stored and the
 * one of 147 is not. Column 1 is disabled early, and its enable whose last
 * symbol is at 200 applies from 202, so the hit of 201 is not stored and the
 * one of 202 is. The first strobe
 * is at crossing 4, so the hit of 5 is never stored, and a pixel high from 5
 * to 7 gives no edge in 6.
 */
enum {
  APPLY_CLEAN,
  APPLY_MASK_EARLY,
  APPLY_MASK_LATE,
  APPLY_ENABLE_EARLY,
  APPLY_ENABLE_LATE,
  APPLY_BEFORE_FIRST,
  APPLY_HIGH_AT_FIRST,
  APPLY_COUNT
};

static const char *const apply_name[APPLY_COUNT] = {
    "none", "mask applied a crossing early", "mask applied a crossing late",
    "enable applied a crossing early", "enable applied a crossing late",
    "hit before the first sampled crossing stored",
    "pixel high before the first sampled crossing taken as an edge there"};

static int run_apply(int fault) {
  unsigned symbols[16];
  int count;
  test_item_t items[4];
  int errors;
  lane_state = (1ULL << 58) - 1;
  nd_model_init(ROWS, COLS, CHIP);
  nd_model_option("free_service_positions", 1);

  for (long s = 4; s < 900; s += 4) {
    count = 0;
    if (s == 8) {
      symbol(s, 2, 0);
    } else if (s == 120) {
      queue_write(symbols, &count, 0x10, 5);
      queue_write(symbols, &count, 0x11, 1);
      queue_write(symbols, &count, 0x12, 0x10);
    } else if (s == 40) {
      queue_write(symbols, &count, 0x09, 0xFFFD);
    } else if (s == 192) {
      queue_write(symbols, &count, 0x09, 0xFFFF);
    } else if (s == 508) {
      symbol(s, 1, 0x6 << 5 | 1);
    } else if (s == 648) {
      symbol(s, 1, 0x3 << 5 | 2);
    } else if (s == 704) {
      symbol(s, 1, 0x6 << 5 | 3);
    } else if ((s > 40 && s < 52) || (s > 120 && s < 156) || (s > 192 && s < 204)) {
      continue;
    } else {
      symbol(s, 4, 0);
    }
    if (count) send_at(s, symbols, count);
  }

  hit(1, 1, 5, 6);
  hit(1, 2, 5, 8);
  hit(5, 2, 146, 147);
  hit(5, 2, 148, 149);
  hit(5, 3, 147, 148);
  hit(2, 9, 201, 202);
  hit(3, 9, 202, 203);

  /* Crossing 505 names the hit of 5, 646 and 647 the mask pair, 701 and 702 the disable */
  event_header(&items[0], 1 << 2 | 2, 505 - 8, 0);
  if (fault == APPLY_BEFORE_FIRST) add_hit(&items[0], 1, 1, 1);
  event_header(&items[1], 1 << 2 | 1, 506 - 8, 1);
  if (fault == APPLY_HIGH_AT_FIRST) add_hit(&items[1], 1, 2, 2);
  send_stream(0, items, 2, 560);

  event_header(&items[0], 2 << 2 | 1, 646 - 8, 2);
  if (fault != APPLY_MASK_EARLY) add_hit(&items[0], 5, 2, 1);
  event_header(&items[1], 2 << 2 | 0, 647 - 8, 3);
  add_hit(&items[1], 5, 3, 1);
  if (fault == APPLY_MASK_LATE) add_hit(&items[1], 5, 2, 1);
  send_stream(1, items, 2, 660);

  event_header(&items[0], 3 << 2 | 2, 701 - 8, 4);
  if (fault == APPLY_ENABLE_EARLY) add_hit(&items[0], 2, 9, 1);
  event_header(&items[1], 3 << 2 | 1, 702 - 8, 5);
  if (fault != APPLY_ENABLE_LATE) add_hit(&items[1], 3, 9, 1);
  send_stream(2, items, 2, 760);

  errors = nd_model_finish();
  printf("apply crossings with fault '%s': %d errors, %ld checks\n", apply_name[fault], errors,
         nd_model_checks());
  return errors;
}

/*
 * A write that masks pixels (2,2) and (2,3) has its last symbol in crossing 100,
 * so it goes into the broadcast word of 102. The leading edge of (2,2) in 102 is
 * stored and that of (2,3) in 103 is not. With a calibration firing in 102, the
 * write moves to the word of 103 and the edge of 103 is stored too.
 */
enum { MASK_CLEAN, MASK_EARLY, MASK_LATE, MASK_INJECTION, MASK_INJECTION_IGNORED, MASK_COUNT };

static const char *const mask_name[MASK_COUNT] = {
    "none", "mask applied a crossing early", "mask applied a crossing late",
    "none, with an injection in the word", "injection word not skipped"};

static int run_mask(int fault) {
  unsigned symbols[16];
  int count = 0;
  int injection = fault == MASK_INJECTION || fault == MASK_INJECTION_IGNORED;
  test_item_t items[2];
  int errors;
  lane_state = (1ULL << 58) - 1;
  nd_model_init(ROWS, COLS, CHIP);
  nd_model_option("free_service_positions", 1);

  queue_write(symbols, &count, 0x10, 2);
  queue_write(symbols, &count, 0x11, 1);
  queue_write(symbols, &count, 0x12, 0x1010);
  for (long s = 4, next = 0; s < 900; s += 4) {
    if (s == 8) {
      symbol(s, 2, 0);
    } else if (s == 56 && injection) {
      symbol(s, 7, CHIP << 6);
    } else if (s == 60 && injection) {
      symbol(s, 0, 42);
    } else if (s >= 68 && next < count) {
      nd_model_symbol(s, symbols[next++]);
    } else if (s == 604) {
      symbol(s, 1, 0x3 << 5 | 5);
    } else {
      symbol(s, 4, 0);
    }
  }
  hit(2, 2, 102, 103);
  hit(2, 3, 103, 104);

  event_header(&items[0], 5 << 2 | 1, 602 - 8, 0);
  if (fault != MASK_EARLY) add_hit(&items[0], 2, 2, 1);
  event_header(&items[1], 5 << 2 | 0, 603 - 8, 1);
  if (fault == MASK_LATE || fault == MASK_INJECTION) add_hit(&items[1], 2, 3, 1);
  send_stream(0, items, 2, 700);

  errors = nd_model_finish();
  printf("pixel mask timing with fault '%s': %d errors, %ld checks\n", mask_name[fault], errors,
         nd_model_checks());
  return errors;
}

/*
 * Service frame positions on lane 0, one frame a crossing from crossing 10 and
 * with one crossing skipped after frame 159. SERVICE_RATIO is written to 10 in
 * crossing 80 (frame 70, position 20), so frame 99 is still a service frame and
 * then every tenth. A write of 1 (taken as 2) in crossing 148, where frame 138 is
 * taken and frame 139 chosen, may load either value, so the next service frame is
 * 141 or 149. A write of 0 in crossing 200 stops them after frame 191. A write of
 * 3 in crossing 240, where frame 229 is taken, is loaded from frame 230 or 231 on,
 * so the next service frame is 233 or 234. A reset then starts again at 50.
 */
enum {
  POSITIONS_CLEAN,
  POSITIONS_LATE_LOADS,
  POSITIONS_FIRST_EARLY,
  POSITIONS_RATIO_AT_ONCE,
  POSITIONS_ONE_KEPT,
  POSITIONS_AFTER_ZERO,
  POSITIONS_THREE_EARLY,
  POSITIONS_RATIO_KEPT_OVER_RESET,
  POSITIONS_COUNT
};

static const char *const positions_name[POSITIONS_COUNT] = {
    "none", "none, with the later of the allowed loads", "first service frame one early",
    "new ratio used before the next service frame", "ratio 1 not taken as 2",
    "service frame with the ratio at 0", "ratio 3 applied a frame early",
    "ratio kept over a reset"};

static int positions_service(int fault, int epoch, long frame) {
  int late = fault == POSITIONS_LATE_LOADS;
  if (epoch == 1) {
    if (fault == POSITIONS_RATIO_KEPT_OVER_RESET) return frame % 3 == 2;
    return frame == 49 || frame == 99;
  }
  if (fault == POSITIONS_FIRST_EARLY && frame < 50) return frame == 48;
  if (fault == POSITIONS_RATIO_AT_ONCE && frame < 100) return frame == 49 || frame == 80 || frame == 90;
  if (frame < 100) return frame == 49 || frame == 99;
  if (frame < 140) return frame % 10 == 9;
  if (fault == POSITIONS_ONE_KEPT && frame > 139 && frame < 192) return frame > (late ? 148 : 140);
  if (frame < 192) return frame % 2 == 1 && frame >= (late ? 149 : 141);
  if (frame < 230) return fault == POSITIONS_AFTER_ZERO && frame == 193;
  if (fault == POSITIONS_THREE_EARLY && frame < 233) return frame == 232;
  return frame >= 233 && (frame - (late ? 234 : 233)) % 3 == 0;
}

static int run_positions(int fault) {
  unsigned symbols[16];
  int count, errors;
  unsigned counter = 0;
  lane_state = (1ULL << 58) - 1;
  nd_model_init(ROWS, COLS, CHIP);

  for (long s = 4; s < 320; s += 4) {
    count = 0;
    if (s == 72) {
      queue_write(symbols, &count, 0x06, 10);
    } else if (s == 140) {
      queue_write(symbols, &count, 0x06, 1);
    } else if (s == 192) {
      queue_write(symbols, &count, 0x06, 0);
    } else if (s == 232) {
      queue_write(symbols, &count, 0x06, 3);
    } else if ((s > 72 && s <= 80) || (s > 140 && s <= 148) || (s > 192 && s <= 200) ||
               (s > 232 && s <= 240)) {
      continue;
    } else {
      symbol(s, 4, 0);
    }
    if (count) send_at(s, symbols, count);
  }
  for (long f = 0; f < 300; f++) {
    long crossing = f < 160 ? 10 + f : 11 + f;
    if (positions_service(fault, 0, f)) {
      send_payload(ND_SYNC_CONTROL, monitor(counter, 0), crossing);
      counter = (counter + 1) % ND_MONITORS;
    } else {
      send_payload(ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_IDLE << 56, crossing);
    }
  }

  nd_model_reset(320);
  nd_model_reset_release(324);
  lane_state = (1ULL << 58) - 1;
  counter = 0;
  for (long s = 328; s < 500; s += 4) symbol(s, 4, 0);
  for (long f = 0; f < 120; f++) {
    if (positions_service(fault, 1, f)) {
      send_payload(ND_SYNC_CONTROL, monitor(counter, 0), 330 + f);
      counter = (counter + 1) % ND_MONITORS;
    } else {
      send_payload(ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_IDLE << 56, 330 + f);
    }
  }

  errors = nd_model_finish();
  printf("service positions with fault '%s': %d errors, %ld checks\n", positions_name[fault],
         errors, nd_model_checks());
  return errors;
}

/*
 * Trigger counters. Triggers for crossings 600 and 700 are accepted, a
 * TRIG_LATENCY write in crossing 800 starts settling, and the trigger for
 * crossing 900 is rejected. Reads of TRIGGERS_RECEIVED (both halves) and
 * REJECTED_SETTLING follow, then monitor frames of counters 0 to 20.
 */
enum {
  COUNTS_CLEAN,
  COUNTS_RECEIVED,
  COUNTS_ACCEPTED,
  COUNTS_REJECTED_FULL,
  COUNTS_READ_LOW,
  COUNTS_READ_HIGH,
  COUNTS_SELF,
  COUNTS_COUNT
};

static const char *const counts_name[COUNTS_COUNT] = {
    "none", "TRIGGERS_RECEIVED short by one", "rejection counted as accepted",
    "settling rejection counted as table full", "wrong low half read",
    "nonzero high half read", "external trigger counted as a self trigger"};

static int run_trigger_counts(int fault) {
  unsigned symbols[16];
  int count, errors;
  test_item_t items[2];
  unsigned values[ND_MONITORS] = {0};
  lane_state = (1ULL << 58) - 1;
  nd_model_init(ROWS, COLS, CHIP);
  nd_model_option("free_service_positions", 1);

  for (long s = 4; s < 1300; s += 4) {
    count = 0;
    if (s == 8) {
      symbol(s, 2, 0);
    } else if (s == 604 || s == 704 || s == 904) {
      symbol(s, 1, 0x8 << 5 | (unsigned)(s / 100));
    } else if (s == 792) {
      queue_write(symbols, &count, 0x01, 500);
    } else if (s == 1000) {
      queue_read(symbols, &count, 0x42);
      queue_read(symbols, &count, 0x43);
      queue_read(symbols, &count, 0x48);
    } else if ((s > 792 && s <= 800) || (s > 1000 && s <= 1020)) {
      continue;
    } else {
      symbol(s, 4, 0);
    }
    if (count) send_at(s, symbols, count);
  }

  event_header(&items[0], 6 << 2 | 3, 600 - 8, 0);
  send_stream(0, &items[0], 1, 650);
  event_header(&items[0], 7 << 2 | 3, 700 - 8, 1);
  send_stream(1, &items[0], 1, 750);
  memset(&items[1], 0, sizeof(items[1]));
  items[1].is_marker = 1;
  items[1].mode.bcid_enable = items[1].mode.l1id_enable = 1;
  items[1].first_l1id = 2;
  items[1].count = 1;
  send_stream(2, &items[1], 1, 950);

  send_payload(ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_IDLE << 56, 1040);
  send_payload(ND_SYNC_CONTROL, readback(0, 0x42, fault == COUNTS_READ_LOW ? 2 : 3), 1050);
  send_payload(ND_SYNC_CONTROL, readback(0, 0x43, fault == COUNTS_READ_HIGH ? 1 : 0), 1051);
  send_payload(ND_SYNC_CONTROL, readback(0, 0x48, 1), 1052);

  values[1] = fault == COUNTS_RECEIVED ? 2 : 3;
  values[2] = fault == COUNTS_ACCEPTED ? 3 : 2;
  values[3] = fault == COUNTS_REJECTED_FULL ? 1 : 0;
  values[4] = fault == COUNTS_REJECTED_FULL ? 0 : 1;
  values[15] = fault == COUNTS_SELF ? 1 : 0;
  for (unsigned k = 0; k < ND_MONITORS; k++)
    send_payload(ND_SYNC_CONTROL, monitor(k, values[k]), 1100 + k);
  send_payload(ND_SYNC_CONTROL, (unsigned long long)ND_BLOCK_IDLE << 56, 1290);

  errors = nd_model_finish();
  printf("trigger counters with fault '%s': %d errors, %ld checks\n", counts_name[fault], errors,
         nd_model_checks());
  return errors;
}

static void marker(test_item_t *item, unsigned first_l1id, unsigned count) {
  memset(item, 0, sizeof(*item));
  item->is_marker = 1;
  item->mode.bcid_enable = item->mode.l1id_enable = 1;
  item->first_l1id = first_l1id;
  item->count = count;
}

/*
 * Rejection markers around ECRs, external triggers, L = 500, W = 1, BCR at 8.
 * The triggers in the symbols of 604 and 704 are accepted with L1IDs 0 and 1. A
 * TRIG_LATENCY write ends at 720 and settling rejects those of 728, 732 and 740,
 * while the event of 704 has not left yet. ECRs at 724 and 736 give them L1IDs
 * 0, 1 and 0. The trigger of 2004 comes after settling and gets 1. A second
 * write ends at 2112, an ECR at 2116 restarts the count, and the triggers of
 * 2120 and 2124 are rejected with L1IDs 0 and 1, after the last event. The
 * specification does not say whether an ECR splits a run, so one marker over
 * the ECR passes, and so do markers split at it.
 */
enum {
  ECR_ONE_MARKER,
  ECR_SPLIT_AT_ECR,
  ECR_SPLIT_BEFORE_ECR,
  ECR_EVENT_PLUS_ONE,
  ECR_COUNTED_ON,
  ECR_RUN_SHORT,
  ECR_MARKER_AHEAD,
  ECR_LAST_PLUS_ONE,
  ECR_LAST_SHORT,
  ECR_LAST_LONG,
  ECR_LATE_EVENT_L1ID,
  ECR_CASES
};

static const char *const ecr_name[ECR_CASES] = {
    "none, one marker over the ECR", "none, markers split at the ECR",
    "none, markers split before the ECR", "marker after the event with its L1ID + 1",
    "second marker counting on through the ECR", "marker one trigger short",
    "marker ahead of the event before its run", "last marker with the last event's L1ID + 1",
    "last marker one trigger short", "last marker one trigger long",
    "event after the run with the ECR ignored"};

static int run_ecr_markers(int fault) {
  unsigned symbols[16];
  int count, errors;
  test_item_t items[4];
  lane_state = (1ULL << 58) - 1;
  nd_model_init(ROWS, COLS, CHIP);
  nd_model_option("free_service_positions", 1);

  for (long s = 4; s < 2400; s += 4) {
    count = 0;
    if (s == 8) {
      symbol(s, 2, 0);
    } else if (s == 604 || s == 704 || s == 728 || s == 732 || s == 740 || s == 2004 ||
               s == 2120 || s == 2124) {
      symbol(s, 1, 0x8 << 5 | (unsigned)(s / 4 % 32));
    } else if (s == 712 || s == 2104) {
      queue_write(symbols, &count, 0x01, 500);
    } else if (s == 724 || s == 736 || s == 2116) {
      symbol(s, 3, 0);
    } else if ((s > 712 && s <= 720) || (s > 2104 && s <= 2112)) {
      continue;
    } else {
      symbol(s, 4, 0);
    }
    if (count) send_at(s, symbols, count);
  }

  event_header(&items[0], (604 / 4 % 32) << 2 | 3, 600 - 8, 0);
  send_stream(0, items, 1, 650);

  /* The run of 728 to 740, behind the event of 704 */
  event_header(&items[0], (704 / 4 % 32) << 2 | 3, 700 - 8, 1);
  count = 1;
  if (fault == ECR_SPLIT_AT_ECR || fault == ECR_COUNTED_ON) {
    marker(&items[count++], 0, 2);
    marker(&items[count++], fault == ECR_COUNTED_ON ? 2 : 0, 1);
  } else if (fault == ECR_SPLIT_BEFORE_ECR) {
    marker(&items[count++], 0, 1);
    marker(&items[count++], 1, 2);
  } else {
    marker(&items[count++], fault == ECR_EVENT_PLUS_ONE ? 2 : 0, fault == ECR_RUN_SHORT ? 2 : 3);
  }
  if (fault == ECR_MARKER_AHEAD) {
    test_item_t event = items[0];
    items[0] = items[1];
    items[1] = event;
  }
  send_stream(1, items, count, 750);

  event_header(&items[0], (2004 / 4 % 32) << 2 | 3, 2000 - 8, fault == ECR_LATE_EVENT_L1ID ? 3 : 1);
  send_stream(2, items, 1, 2050);

  /* The run of 2120 and 2124, after the last event */
  marker(&items[0], fault == ECR_LAST_PLUS_ONE ? 2 : 0,
         fault == ECR_LAST_SHORT ? 1 : fault == ECR_LAST_LONG ? 3 : 2);
  send_stream(3, items, 1, 2200);

  errors = nd_model_finish();
  printf("markers around ECRs with fault '%s': %d errors, %ld checks\n", ecr_name[fault], errors,
         nd_model_checks());
  return errors;
}

/*
 * Self triggers of pixel (0,0) around ECRs, L = 500, W = 1, BCR at 8. A hit-OR
 * rise in h is made into a trigger in h + 2 for crossing h + 500. The ECR of 200
 * meets the trigger of the rise in 198 and gives it L1ID 0, the one of 300 comes
 * after that of the rise in 297 (L1ID 2), and the one of 400 before that of the
 * rise in 399 (L1ID 0). A TRIG_LATENCY write ends at 508 and an ECR follows at
 * 512, so the rises in 520, 560 and 580 are rejected with L1IDs 0, 0 (after the
 * ECR of 540) and 1, while the event of 899 (L1ID 0) is still to leave. The rise
 * in 2100 comes after settling, so its trigger has L1ID 2 and tag 11.
 */
enum {
  SELF_ONE_MARKER,
  SELF_SPLIT_AT_ECR,
  SELF_ECR_AT_ARRIVAL_OLD,
  SELF_ECR_AFTER_NEW,
  SELF_ECR_BEFORE_OLD,
  SELF_EVENT_PLUS_ONE,
  SELF_COUNTED_ON,
  SELF_LATE_EVENT_L1ID,
  SELF_CASES
};

static const char *const self_name[SELF_CASES] = {
    "none, one marker over the ECR", "none, markers split at the ECR",
    "ECR of the arrival crossing after the trigger", "ECR of the next crossing before the trigger",
    "ECR of the crossing before ignored", "marker after the event with its L1ID + 1",
    "second marker counting on through the ECR", "event after the run with the ECR ignored"};

static int run_self_ecr(int fault) {
  static const long rises[] = {100, 150, 198, 230, 297, 330, 360, 399, 520, 560, 580, 2100};
  static const int accepted[] = {1, 1, 1, 1, 1, 1, 1, 1, 0, 0, 0, 1};
  unsigned l1ids[] = {0, 1, 0, 1, 2, 0, 1, 0, 0, 0, 1, 2};
  unsigned symbols[16];
  int count, errors, stream = 0;
  test_item_t items[3];
  lane_state = (1ULL << 58) - 1;
  nd_model_init(ROWS, COLS, CHIP);
  nd_model_option("free_service_positions", 1);

  if (fault == SELF_ECR_AT_ARRIVAL_OLD) l1ids[2] = 2;
  if (fault == SELF_ECR_AFTER_NEW) l1ids[4] = 0;
  if (fault == SELF_ECR_BEFORE_OLD) l1ids[7] = 2;
  if (fault == SELF_LATE_EVENT_L1ID) l1ids[11] = 3;

  for (long s = 4; s < 2700; s += 4) {
    count = 0;
    if (s == 8) {
      symbol(s, 2, 0);
    } else if (s == 20) {
      queue_write(symbols, &count, 0x12, 0x0040);
    } else if (s == 32) {
      queue_write(symbols, &count, 0x03, 1);
    } else if (s == 500) {
      queue_write(symbols, &count, 0x01, 500);
    } else if (s == 200 || s == 300 || s == 400 || s == 512 || s == 540) {
      symbol(s, 3, 0);
    } else if ((s > 20 && s <= 28) || (s > 32 && s <= 40) || (s > 500 && s <= 508)) {
      continue;
    } else {
      symbol(s, 4, 0);
    }
    if (count) send_at(s, symbols, count);
  }
  for (int k = 0; k < 12; k++) hit(0, 0, rises[k], rises[k] + 1);

  for (int k = 0; k < 12; k++) {
    long t = rises[k] + 500;
    if (!accepted[k]) continue;
    event_header(&items[0], (unsigned)k, (unsigned)(t - 8), l1ids[k]);
    items[0].flags = 2;
    add_hit(&items[0], 0, 0, 1);
    count = 1;

    /* The run of rejections leaves behind the event of 899 */
    if (k == 7 && (fault == SELF_SPLIT_AT_ECR || fault == SELF_COUNTED_ON)) {
      marker(&items[count++], 0, 1);
      marker(&items[count++], fault == SELF_COUNTED_ON ? 1 : 0, 2);
    } else if (k == 7) {
      marker(&items[count++], fault == SELF_EVENT_PLUS_ONE ? 1 : 0, 3);
    }
    send_stream((unsigned)(stream++ % 16), items, count, t + 15);
  }

  errors = nd_model_finish();
  printf("self triggers around ECRs with fault '%s': %d errors, %ld checks\n", self_name[fault],
         errors, nd_model_checks());
  return errors;
}

/*
 * A run of 65,540 rejected triggers, longer than a marker's count can hold. The
 * trigger for 100 is accepted with L1ID 0. TRIG_LATENCY is written every 800
 * crossings from 200 on, so settling rejects every trigger of the symbols after
 * the first write, four to a symbol, until the run is complete. The run starts at
 * L1ID 1, and its last five triggers, past the 65,535 a marker can count, have
 * L1IDs 0 to 4. The trigger after settling has L1ID 5. The rest of the run may
 * follow in a marker of its own, or be seen only from that L1ID. With no event
 * after the run the rest is not seen at all, which the specification does not
 * rule on, and the model takes it as unmarked.
 */
enum {
  SAT_SPLIT,
  SAT_UNMARKED,
  SAT_LATE_SPLIT,
  SAT_NO_EVENT,
  SAT_SHORT,
  SAT_WRONG_CONTINUATION,
  SAT_CONTINUATION_LONG,
  SAT_EVENT_L1ID,
  SAT_CASES
};

static const char *const saturation_name[SAT_CASES] = {
    "none, rest in a second marker", "none, rest seen from the next event",
    "none, second marker after two unmarked triggers", "none, no event after the run",
    "marker short of 65,535 with the rest unmarked", "second marker with an L1ID outside the run",
    "second marker one trigger long", "event after the run with a wrong L1ID"};

enum { SAT_RUN = 65540 };

static int run_saturation(int fault) {
  unsigned symbols[16];
  int count, errors;
  long rejected = 0, last_write = 0, after;
  test_item_t items[3];
  lane_state = (1ULL << 58) - 1;
  nd_model_init(ROWS, COLS, CHIP);
  nd_model_option("free_service_positions", 1);

  symbol(4, 4, 0);
  symbol(8, 2, 0);
  for (long s = 12; s < 200; s += 4) symbol(s, s == 104 ? 1 : 4, s == 104 ? 0x8 << 5 | 26 : 0);
  for (long s = 200; rejected < SAT_RUN; s += 4) {
    if (s % 800 == 200) {
      count = 0;
      queue_write(symbols, &count, 0x01, 500);
      send_at(s, symbols, count);
      last_write = s + 8;
      s += 8;
    } else {
      unsigned pattern = SAT_RUN - rejected >= 4 ? 0xF : (1u << (SAT_RUN - rejected)) - 1;
      symbol(s, 1, pattern << 5 | (unsigned)(s / 4 % 32));
      rejected += SAT_RUN - rejected >= 4 ? 4 : SAT_RUN - rejected;
    }
  }
  after = (last_write + 1200) / 4 * 4;
  for (long s = last_write + 4; s < after + 200; s += 4) {
    if (s == after && fault != SAT_NO_EVENT) {
      symbol(s, 1, 0x8 << 5 | (unsigned)(s / 4 % 32));
    } else {
      symbol(s, 4, 0);
    }
  }

  event_header(&items[0], 26 << 2 | 3, 100 - 8, 0);
  send_stream(0, items, 1, 150);

  count = 0;
  marker(&items[count++], 1, fault == SAT_SHORT ? 65534 : 65535);
  if (fault == SAT_SPLIT || fault == SAT_CONTINUATION_LONG) {
    marker(&items[count++], 0, fault == SAT_CONTINUATION_LONG ? 6 : 5);
  } else if (fault == SAT_LATE_SPLIT) {
    marker(&items[count++], 2, 3);
  } else if (fault == SAT_WRONG_CONTINUATION) {
    marker(&items[count++], 7, 5);
  }
  if (fault != SAT_NO_EVENT) {
    event_header(&items[count++], (unsigned)(after / 4 % 32) << 2 | 3, (unsigned)(after - 4 - 8),
                 fault == SAT_EVENT_L1ID ? 6 : 5);
  }
  send_stream(1, items, count, after + 100);

  errors = nd_model_finish();
  printf("saturated marker with fault '%s': %d errors, %ld checks\n", saturation_name[fault],
         errors, nd_model_checks());
  return errors;
}

/*
 * An ECR as the first symbol after a lock regain, in crossing 300, with the
 * hit-OR rise of pixel (0,0) in 298. With the strobe 2 cycles late the hit-OR
 * reaches the trigger unit in phase 0 of 300, ahead of the ECR, so the trigger
 * keeps the old count (L1ID 1) and the rise in 330 gets 0. With the strobe 1
 * cycle late it arrives in phase 1 and takes the new count, 0 and then 1.
 */
enum { REGAIN_TWO, REGAIN_ONE, REGAIN_TWO_NEW, REGAIN_ONE_OLD, REGAIN_CASES };

static const char *const regain_name[REGAIN_CASES] = {
    "none, 2 cycles late", "none, 1 cycle late", "2 cycles late with the new count",
    "1 cycle late with the old count"};

static int run_regain_ecr(int fault) {
  static const long rises[] = {100, 298, 330};
  int late = fault == REGAIN_TWO || fault == REGAIN_TWO_NEW ? 2 : 1;
  int old_count = fault == REGAIN_TWO || fault == REGAIN_ONE_OLD;
  unsigned l1ids[] = {0, old_count ? 1 : 0, old_count ? 0 : 1};
  unsigned symbols[16];
  int count, errors;
  test_item_t item;
  lane_state = (1ULL << 58) - 1;
  nd_model_init(ROWS, COLS, CHIP);
  nd_model_option("free_service_positions", 1);

  nd_model_lock(200, 0);
  nd_model_lock(290, 1);
  nd_model_strobe_late(300, late);
  for (long s = 4; s < 1000; s += 4) {
    count = 0;
    if (s == 8) {
      symbol(s, 2, 0);
    } else if (s == 20) {
      queue_write(symbols, &count, 0x12, 0x0040);
    } else if (s == 32) {
      queue_write(symbols, &count, 0x03, 1);
    } else if (s == 300) {
      symbol(s, 3, 0);
    } else if ((s > 20 && s <= 28) || (s > 32 && s <= 40)) {
      continue;
    } else {
      symbol(s, 4, 0);
    }
    if (count) send_at(s, symbols, count);
  }
  for (int k = 0; k < 3; k++) hit(0, 0, rises[k], rises[k] + 1);

  for (int k = 0; k < 3; k++) {
    long t = rises[k] + 500;
    event_header(&item, (unsigned)k, (unsigned)(t - 8), l1ids[k]);
    item.flags = 2;
    add_hit(&item, 0, 0, 1);
    send_stream((unsigned)k, &item, 1, t + 15);
  }

  errors = nd_model_finish();
  printf("ECR at a lock regain with fault '%s': %d errors, %ld checks\n", regain_name[fault],
         errors, nd_model_checks());
  return errors;
}

/*
 * Rejections of a full table around an ECR, L = 500, W = 1, BCR at 8. The
 * symbols of 604 to 632 carry four triggers each, for crossings 600 to 631, with
 * L1IDs 0 to 31, and their events stay in the table until 700. An ECR at 636
 * comes before the triggers of 640 and 644, which the full table rejects with
 * L1IDs 0 and 1. The trigger of 804 is accepted with L1ID 2.
 */
enum { FULL_CLEAN, FULL_EVENT_PLUS_ONE, FULL_NO_RESTART, FULL_MARKER_EARLY, FULL_CASES };

static const char *const full_name[FULL_CASES] = {
    "none", "marker after the last event with its L1ID + 1", "event after the run with the ECR ignored",
    "marker between the events of the full table"};

static int run_full_ecr(int fault) {
  static test_item_t items[18];
  int count, errors;
  lane_state = (1ULL << 58) - 1;
  nd_model_init(ROWS, COLS, CHIP);
  nd_model_option("free_service_positions", 1);

  for (long s = 4; s < 900; s += 4) {
    if (s == 8) {
      symbol(s, 2, 0);
    } else if (s >= 604 && s <= 632) {
      symbol(s, 1, 0xF << 5 | (unsigned)(s / 4 % 32));
    } else if (s == 636) {
      symbol(s, 3, 0);
    } else if (s == 640 || s == 644 || s == 804) {
      symbol(s, 1, 0x8 << 5 | (unsigned)(s / 4 % 32));
    } else {
      symbol(s, 4, 0);
    }
  }

  for (int half = 0; half < 2; half++) {
    count = 0;
    for (int k = 16 * half; k < 16 * half + 16; k++) {
      long symbol_crossing = 604 + 4 * (k / 4);
      unsigned bit = 3 - (unsigned)(k % 4);
      event_header(&items[count++], (unsigned)(symbol_crossing / 4 % 32) << 2 | bit,
                   (unsigned)(symbol_crossing - 1 - bit - 8), (unsigned)k);
      if (k == 27 && fault == FULL_MARKER_EARLY) marker(&items[count++], 0, 2);
    }
    if (half == 1 && fault != FULL_MARKER_EARLY)
      marker(&items[count++], fault == FULL_EVENT_PLUS_ONE ? 32 : 0, 2);
    send_stream((unsigned)half, items, count, 700 + 20 * half);
  }

  event_header(&items[0], (804 / 4 % 32) << 2 | 3, 800 - 8, fault == FULL_NO_RESTART ? 34 : 2);
  send_stream(2, items, 1, 850);

  errors = nd_model_finish();
  printf("full table around an ECR with fault '%s': %d errors, %ld checks\n", full_name[fault],
         errors, nd_model_checks());
  return errors;
}

int main(void) {
  for (int fault = 0; fault < ECR_CASES; fault++) {
    char what[112];
    int clean = fault <= ECR_SPLIT_BEFORE_ECR;
    snprintf(what, sizeof(what), "ECR marker case '%s' must %s", ecr_name[fault],
             clean ? "pass" : "be reported");
    expect(clean ? run_ecr_markers(fault) == 0 : run_ecr_markers(fault) > 0, what);
  }
  expect(run_full_ecr(FULL_CLEAN) == 0, "a full table's marker after an ECR must pass");
  for (int fault = FULL_EVENT_PLUS_ONE; fault < FULL_CASES; fault++) {
    char what[112];
    snprintf(what, sizeof(what), "full table fault '%s' must be reported", full_name[fault]);
    expect(run_full_ecr(fault) > 0, what);
  }
  for (int fault = 0; fault < SELF_CASES; fault++) {
    char what[112];
    int clean = fault <= SELF_SPLIT_AT_ECR;
    snprintf(what, sizeof(what), "self-trigger ECR case '%s' must %s", self_name[fault],
             clean ? "pass" : "be reported");
    expect(clean ? run_self_ecr(fault) == 0 : run_self_ecr(fault) > 0, what);
  }
  for (int fault = 0; fault < REGAIN_CASES; fault++) {
    char what[112];
    int clean = fault <= REGAIN_ONE;
    snprintf(what, sizeof(what), "regain ECR case '%s' must %s", regain_name[fault],
             clean ? "pass" : "be reported");
    expect(clean ? run_regain_ecr(fault) == 0 : run_regain_ecr(fault) > 0, what);
  }
  for (int fault = 0; fault < SAT_CASES; fault++) {
    char what[112];
    int clean = fault <= SAT_NO_EVENT;
    snprintf(what, sizeof(what), "saturation case '%s' must %s", saturation_name[fault],
             clean ? "pass" : "be reported");
    expect(clean ? run_saturation(fault) == 0 : run_saturation(fault) > 0, what);
  }

  expect(run_mask(MASK_CLEAN) == 0, "a mask applied with the word two crossings on must pass");
  expect(run_mask(MASK_INJECTION) == 0,
         "a mask moved past an injection word must pass");
  for (int fault = MASK_EARLY; fault < MASK_COUNT; fault++) {
    char what[96];
    if (fault == MASK_INJECTION) continue;
    snprintf(what, sizeof(what), "mask timing fault '%s' must be reported", mask_name[fault]);
    expect(run_mask(fault) > 0, what);
  }

  expect(run_apply(APPLY_CLEAN) == 0, "hits at the exact apply crossings must pass");
  for (int fault = APPLY_MASK_EARLY; fault < APPLY_COUNT; fault++) {
    char what[96];
    snprintf(what, sizeof(what), "apply fault '%s' must be reported", apply_name[fault]);
    expect(run_apply(fault) > 0, what);
  }

  expect(run_readback_order(ORDER_CLEAN) == 0, "readbacks in choice order must pass");
  for (int fault = 1; fault < ORDER_COUNT; fault++) {
    char what[96];
    snprintf(what, sizeof(what), "readback fault '%s' must be reported", order_name[fault]);
    expect(run_readback_order(fault) > 0, what);
  }

  expect(run_matrix_order(MATRIX_CLEAN) == 0, "matrix reads overtaking across cores must pass");
  expect(run_matrix_order(MATRIX_RESYNC_CLEAN) == 0,
         "a matrix read lost in a resync of its column must pass");
  for (int fault = MATRIX_ONE_CORE_SWAPPED; fault < MATRIX_COUNT; fault++) {
    char what[96];
    snprintf(what, sizeof(what), "matrix readback fault '%s' must be reported", matrix_name[fault]);
    expect(run_matrix_order(fault) > 0, what);
  }

  expect(run_core_store(STORE_CLEAN) == 0,
         "a read dropped and counted with its core's store full must pass");
  for (int fault = STORE_NOT_COUNTED; fault < STORE_COUNT; fault++) {
    char what[96];
    snprintf(what, sizeof(what), "core store fault '%s' must be reported", store_name[fault]);
    expect(run_core_store(fault) > 0, what);
  }

  expect(run_upset(UPSET_CLEAN) == 0, "a token upset with its tokens and counts must pass");
  for (int fault = UPSET_NO_TOKEN; fault < UPSET_COUNT; fault++) {
    char what[96];
    snprintf(what, sizeof(what), "token upset fault '%s' must be reported", upset_name[fault]);
    expect(run_upset(fault) > 0, what);
  }

  expect(run_held_slots(HELD_CLEAN) == 0,
         "slots held by a lost token with one left free must give an exact HITS_LOST");
  for (int fault = HELD_LOST_READ; fault < HELD_COUNT; fault++) {
    char what[96];
    snprintf(what, sizeof(what), "held slots fault '%s' must be reported", held_name[fault]);
    expect(run_held_slots(fault) > 0, what);
  }

  expect(run_open_region(OPEN_TOT_KEPT) == 0,
         "an edge lost beside held slots, told by its ToT, must pass");
  expect(run_open_region(OPEN_TOT_SECOND_KEPT) == 0,
         "the first of two edges lost beside held slots, told by its ToT, must pass");
  expect(run_open_region(OPEN_TIE) == 0,
         "one of two edges of one ToT lost beside held slots, and counted, must pass");
  for (int fault = OPEN_FREE_EDGE_MISSING; fault < OPEN_COUNT; fault++) {
    char what[96];
    snprintf(what, sizeof(what), "held slot fault '%s' must be reported", open_name[fault]);
    expect(run_open_region(fault) > 0, what);
  }

  expect(run_drops(DROPS_CLEAN) == 0,
         "a slot dropped after a disable and one decided after both resyncs must pass");
  for (int fault = DROPS_NOT_COUNTED; fault < DROPS_COUNT; fault++) {
    char what[96];
    snprintf(what, sizeof(what), "dropped hits fault '%s' must be reported", drops_name[fault]);
    expect(run_drops(fault) > 0, what);
  }

  expect(run_outside(OUTSIDE_CLEAN) == 0,
         "reads outside the matrix dropped and counted, beside answered reads, must pass");
  for (int fault = OUTSIDE_ANSWERED; fault < OUTSIDE_COUNT; fault++) {
    char what[96];
    snprintf(what, sizeof(what), "outside read fault '%s' must be reported", outside_name[fault]);
    expect(run_outside(fault) > 0, what);
  }

  expect(run_rotation(ROTATION_CLEAN) == 0,
         "a monitor frame taken in the reset crossing before the reset must pass");
  expect(run_rotation(ROTATION_CUT_CLEAN) == 0,
         "a monitor frame cut off by the reset at its lane's last take must pass");
  for (int fault = ROTATION_SKIPPED; fault < ROTATION_COUNT; fault++) {
    char what[96];
    snprintf(what, sizeof(what), "rotation fault '%s' must be reported", rotation_name[fault]);
    expect(run_rotation(fault) > 0, what);
  }

  expect(run_positions(POSITIONS_CLEAN) == 0, "service frames at the ratio's positions must pass");
  expect(run_positions(POSITIONS_LATE_LOADS) == 0,
         "service frames with the later load of a write must pass");
  for (int fault = POSITIONS_FIRST_EARLY; fault < POSITIONS_COUNT; fault++) {
    char what[96];
    snprintf(what, sizeof(what), "position fault '%s' must be reported", positions_name[fault]);
    expect(run_positions(fault) > 0, what);
  }

  expect(run_trigger_counts(COUNTS_CLEAN) == 0, "exact trigger counters must pass");
  for (int fault = 1; fault < COUNTS_COUNT; fault++) {
    char what[96];
    snprintf(what, sizeof(what), "trigger counter fault '%s' must be reported", counts_name[fault]);
    expect(run_trigger_counts(fault) > 0, what);
  }

  int clean = run_scenario(FAULT_NONE);
  expect(clean == 0, "the clean scenario must pass");
  expect(nd_model_checks() > 20, "the clean scenario must make checks");
  nd_model_report();
  for (int fault = 1; fault < FAULT_COUNT; fault++) {
    char what[96];
    snprintf(what, sizeof(what), "fault '%s' must be reported", fault_name[fault]);
    expect(run_scenario(fault) > 0, what);
  }
  if (failures == 0) {
    printf("TEST PASSED\n");
    return 0;
  }
  printf("TEST FAILED\n");
  return 1;
}
