/* Reference model: command decoding, registers, pixel configuration, leading edges, region slots */

#include <limits.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "nd_model.h"
#include "nd_model_priv.h"

enum {
  REG_CHIP_INFO = 0x00,
  REG_TRIG_LATENCY = 0x01,
  REG_TRIG_WINDOW = 0x02,
  REG_TRIG_CONTROL = 0x03,
  REG_OUTPUT_MODE = 0x04,
  REG_STREAM_EVENTS = 0x05,
  REG_SERVICE_RATIO = 0x06,
  REG_BUILD_TIMEOUT = 0x07,
  REG_RESYNC_BOUND = 0x08,
  REG_COL_ENABLE_0 = 0x09,
  REG_COL_ENABLE_3 = 0x0C,
  REG_CAL_CONTROL = 0x0D,
  REG_INJECT_ROW_MASK = 0x0E,
  REG_INJECT_COL_MASK = 0x0F,
  REG_PIX_ROW = 0x10,
  REG_PIX_PAIR = 0x11,
  REG_PIX_WRITE = 0x12,
  REG_PIX_READ = 0x13,
  REG_CORE_SELECT = 0x14,
  REG_CORE_READ = 0x15,
  REG_MON_CONTROL = 0x16,
  REG_STATUS = 0x17,
  REG_MONITOR_BASE = 0x40
};

enum {
  MON_BAD_CHECK = 10,
  MON_BROKEN_COMMAND = 11,
  MON_UNEXPECTED_DATA = 12,
  MON_LOCK_LOSS = 13,
  MON_TMR_CORRECTIONS = 14,
  MON_IGNORED_TRIGGERS = 16
};

enum { DECIDE_DELAY = 7, CORE_COLUMNS = 50 };

/* Crossings from the hit-OR of crossing h to the trigger in the table, from the strobe of a
   write's last symbol to the broadcast word that carries it, and from the first strobe after
   reset to the first crossing the pixels sample */
enum { HIT_OR_DELAY = 2, WORD_DELAY = 2, FIRST_SAMPLED = 2 };

/* Cycles of a crossing, the port phase that ends at its crossing edge, and the last window
   cycle a fine phase can name */
enum { CROSSING_CYCLES = 12, SAMPLE_PHASE = 8, FINE_PHASE_LAST = 11 };


/* Crossings around a column enable write in which a leading edge may or may not be taken */
enum { COLUMN_REACH = 16 };

/* Read-write registers and the bits they define */
static const unsigned field_mask[REG_INJECT_COL_MASK + 1] = {
    [REG_TRIG_LATENCY] = 0x03FF,  [REG_TRIG_WINDOW] = 0x0003,     [REG_TRIG_CONTROL] = 0x0001,
    [REG_OUTPUT_MODE] = 0x03FF,   [REG_STREAM_EVENTS] = 0x00FF,   [REG_SERVICE_RATIO] = 0x00FF,
    [REG_BUILD_TIMEOUT] = 0xFFFF, [REG_RESYNC_BOUND] = 0xFFFF,    [REG_COL_ENABLE_0] = 0xFFFF,
    [REG_COL_ENABLE_0 + 1] = 0xFFFF, [REG_COL_ENABLE_0 + 2] = 0xFFFF, [REG_COL_ENABLE_3] = 0x0003,
    [REG_CAL_CONTROL] = 0x01FF,   [REG_INJECT_ROW_MASK] = 0x00FF, [REG_INJECT_COL_MASK] = 0x00FF,
};

static nd_epoch_t epoch;
static nd_decoder_t decoder;
static int initialized;
static ND_VEC(long) lock_changes; /* pairs: crossing, level */
static ND_VEC(long) lock_actual;  /* crossing in which each change was made */
static long lock_next;
static ND_VEC(long) late_strobes; /* pairs: crossing of a late strobe, its delay in cycles */
static unsigned char *disc_level;  /* disc_i of every pixel, across resets */
static int lock_level = 1;
static unsigned monitor_holding[ND_MONITORS];
static long latest_crossing;

static void seen_crossing(long crossing) {
  if (crossing > latest_crossing) latest_crossing = crossing;
}

static long monitor_count(int counter, long before) {
  long count = 0;
  for (long i = 0; i < epoch.counted[counter].size; i++) {
    if (epoch.counted[counter].data[i] < before) count++;
  }
  return count;
}

static void count_monitor(int counter, long crossing) { ND_PUSH(epoch.counted[counter], crossing); }

/* Epochs */

static void free_epoch(void) {
  free(epoch.config);
  free(epoch.config_written);
  free(epoch.config_before);
  ND_FREE(epoch.pixel_events);
  ND_FREE(epoch.column_changes);
  ND_FREE(epoch.triggers);
  ND_FREE(epoch.ecr);
  ND_FREE(epoch.settles);
  ND_FREE(epoch.self_mode_changes);
  ND_FREE(epoch.reads);
  ND_FREE(epoch.injections_expected);
  ND_FREE(epoch.injections_seen);
  ND_FREE(epoch.unaligned);
  ND_FREE(epoch.upsets);
  for (int k = 0; k < ND_MONITORS; k++) ND_FREE(epoch.counted[k]);
  ND_FREE(epoch.edges);
  ND_FREE(epoch.groups);
  ND_FREE(epoch.selects);
  ND_FREE(epoch.select_seen);
  ND_FREE(epoch.expects);
  ND_FREE(epoch.mode_writes);
  ND_FREE(epoch.ratio_writes);
  ND_FREE(epoch.monitor_clears);
}

static void start_epoch(int rows, int cols, unsigned chip_id, int index, long crossing) {
  memset(&epoch, 0, sizeof(epoch));
  epoch.rows = rows;
  epoch.cols = cols;
  epoch.chip_id = chip_id & 7;
  epoch.index = index;
  epoch.start = crossing;
  epoch.release = crossing;
  epoch.aligned_from = LONG_MAX;
  epoch.end = LONG_MAX;
  epoch.config = calloc((size_t)rows * (size_t)cols, 1);
  epoch.config_before = calloc((size_t)rows * (size_t)cols, 1);
  epoch.config_written = malloc((size_t)rows * (size_t)cols * sizeof(long));
  for (long p = 0; p < (long)rows * cols; p++) epoch.config_written[p] = LONG_MIN;
  epoch.registers[REG_CHIP_INFO] = 0x0100 | epoch.chip_id;
  epoch.registers[REG_TRIG_LATENCY] = 500;
  epoch.registers[REG_OUTPUT_MODE] = 0x0060;
  epoch.registers[REG_STREAM_EVENTS] = 16;
  epoch.registers[REG_SERVICE_RATIO] = 50;
  epoch.registers[REG_BUILD_TIMEOUT] = 4095;
  epoch.registers[REG_RESYNC_BOUND] = 1024;
  epoch.registers[REG_COL_ENABLE_0] = 0xFFFF;
  epoch.registers[REG_COL_ENABLE_0 + 1] = 0xFFFF;
  epoch.registers[REG_COL_ENABLE_0 + 2] = 0xFFFF;
  epoch.registers[REG_COL_ENABLE_3] = 0x0003;
  epoch.registers[REG_CAL_CONTROL] = 0x0001;
  epoch.registers[REG_INJECT_ROW_MASK] = 0x00FF;
  epoch.registers[REG_INJECT_COL_MASK] = 0x00FF;
  epoch.row_mask = 0xFF;
  epoch.col_mask = 0xFF;
  epoch.command_code = -1;
  epoch.bcr = LONG_MIN;
  epoch.unaligned_from = -1;
  epoch.monitor_clear = LONG_MAX;
  epoch.bound_off_from = LONG_MAX;
  memset(monitor_holding, 0, sizeof(monitor_holding));
}

/* Column enables and parameters */

static int column_enabled_now(int column) {
  return (epoch.registers[REG_COL_ENABLE_0 + column / 16] >> (column % 16)) & 1;
}

int nd_model_params_at(const nd_epoch_t *state, long crossing, int *latency, int *window) {
  int uncertain = 0;
  *latency = 500;
  *window = 1;
  for (long i = 0; i < state->settles.size; i++) {
    const nd_settle_t *settle = &state->settles.data[i];
    if (crossing > settle->apply_high) {
      *latency = settle->latency;
      *window = settle->window;
    } else if (crossing >= settle->apply_low) {
      uncertain = 1;
    }
  }
  return uncertain;
}

/* Calibration */

/* An injection in crossing f reads inject_enable at the edge of f-1, so it sees a write in the
   word of x only from f = x+2 on */
static unsigned char injection_config(int pixel) {
  long word = epoch.config_written[pixel];
  if (word != LONG_MIN && word + 2 > epoch.cal_fire) return epoch.config_before[pixel];
  return epoch.config[pixel];
}

static void fire_injection(void) {
  int width = (int)(epoch.registers[REG_CAL_CONTROL] & 0xF);
  int fine_phase = (int)((epoch.registers[REG_CAL_CONTROL] >> 5) & 0xF);
  if (width == 0) width = 1;
  if (fine_phase > FINE_PHASE_LAST) fine_phase = FINE_PHASE_LAST;
  for (int row = 0; row < epoch.rows; row++) {
    if (!((epoch.row_mask >> (row % 8)) & 1)) continue;
    for (int col = 0; col < epoch.cols; col++) {
      int pixel = row * epoch.cols + col;
      if (!((epoch.col_mask >> (col % 8)) & 1)) continue;
      if (!((injection_config(pixel) >> 5) & 1)) continue;
      if (epoch.cal_digital) {
        nd_pixel_event_t start = {epoch.cal_fire, pixel, 1, 0, fine_phase};
        nd_pixel_event_t end = {epoch.cal_fire + width, pixel, 2, 0, 0};
        ND_PUSH(epoch.pixel_events, start);
        ND_PUSH(epoch.pixel_events, end);
      } else {
        nd_injection_t injection = {epoch.cal_fire - 1, pixel};
        ND_PUSH(epoch.injections_expected, injection);
      }
    }
  }
  if ((epoch.registers[REG_CAL_CONTROL] >> 4) & 1) {
    epoch.row_mask = ((epoch.row_mask << 1) | (epoch.row_mask >> 7)) & 0xFF;
  }
  epoch.cal_pending = 0;
}

/* Register commands */

/* The write goes into the broadcast word two crossings later, or three when that word
   carries an injection. Hits up to the word's crossing see the old byte. */
static void pixel_write(long crossing, unsigned data) {
  long word = crossing + WORD_DELAY;
  long apply;
  int row = (int)(epoch.registers[REG_PIX_ROW] & 0x1FF);
  int pair = (int)(epoch.registers[REG_PIX_PAIR] & 0xFF);
  int all_rows = (int)((epoch.registers[REG_PIX_PAIR] >> 15) & 1);
  if (epoch.cal_pending && epoch.cal_fire == word) word++;
  apply = word + 1;
  for (int r = all_rows ? 0 : row; r < (all_rows ? epoch.rows : row + 1); r++) {
    for (int j = 0; j < 2; j++) {
      int col = 2 * pair + j;
      unsigned char value = (unsigned char)((data >> (8 * j)) & 0xFF);
      int pixel;
      if (r >= epoch.rows || col >= epoch.cols) continue;
      pixel = r * epoch.cols + col;
      /* Only the mask, hit-OR and fine enables change what the pixel sends */
      if (((epoch.config[pixel] ^ value) & 0xD0) != 0) {
        nd_pixel_event_t event = {apply, pixel, 3, value, 0};
        ND_PUSH(epoch.pixel_events, event);
      }
      epoch.config_before[pixel] = epoch.config[pixel];
      epoch.config_written[pixel] = word;
      epoch.config[pixel] = value;
    }
  }
}

static void push_read(long crossing, unsigned source, unsigned address, unsigned data,
                      unsigned mask) {
  nd_readback_t read = {.crossing = crossing, .source = source, .address = address,
                        .data = data & mask, .mask = mask};
  ND_PUSH(epoch.reads, read);
}

/* A matrix read of a disabled column never reaches the matrix. It counts READBACK_DROPPED
   within 16 cycles of its strobe, so before the next crossing ends. */
static void push_disabled_read(long crossing, unsigned source, unsigned address) {
  nd_readback_t read = {.crossing = crossing, .source = source, .address = address,
                        .dropped = 1, .proof = crossing + 1, .disabled = 1};
  ND_PUSH(epoch.reads, read);
}

static void register_read(long crossing, unsigned address) {
  unsigned data = 0, mask = 0xFFFF;
  if (address <= REG_INJECT_COL_MASK) {
    data = epoch.registers[address];
    mask = address == REG_CHIP_INFO ? 0xFFFF : field_mask[address];
  } else if (address == REG_PIX_ROW) {
    data = epoch.registers[address];
    mask = 0x01FF;
  } else if (address == REG_PIX_PAIR) {
    data = epoch.registers[address];
    mask = 0x80FF;
  } else if (address == REG_CORE_SELECT) {
    data = epoch.registers[address];
    mask = 0x0FFF;
  } else if (address == REG_STATUS) {
    mask = 0;
  } else if (address >= REG_MONITOR_BASE && address < REG_MONITOR_BASE + 2 * ND_MONITORS) {
    int counter = (int)(address - REG_MONITOR_BASE) / 2;
    int high = (int)(address - REG_MONITOR_BASE) % 2;
    int exact = counter == MON_BAD_CHECK || counter == MON_BROKEN_COMMAND ||
                counter == MON_UNEXPECTED_DATA || counter == MON_LOCK_LOSS ||
                counter == MON_TMR_CORRECTIONS || counter == MON_IGNORED_TRIGGERS;
    unsigned long value = (unsigned long)monitor_count(counter, crossing);
    if (!high) {
      monitor_holding[counter] = (unsigned)(value >> 16) & 0xFFFF;
      data = (unsigned)value & 0xFFFF;
    } else {
      data = monitor_holding[counter];
    }
    mask = exact && !epoch.monitor_cleared ? 0xFFFF : 0;
  }
  push_read(crossing, 0, address, data, mask);
}

static void register_write(long crossing, unsigned address, unsigned data) {
  data &= 0xFFFF;
  if (address >= 1 && address <= REG_INJECT_COL_MASK) {
    epoch.registers[address] = data;
  } else if (address == REG_PIX_ROW || address == REG_PIX_PAIR || address == REG_CORE_SELECT) {
    epoch.registers[address] = data;
  }
  if (address == REG_RESYNC_BOUND) {
    if (data != 0xFFFF) {
      epoch.bound_off_from = LONG_MAX;
    } else if (epoch.bound_off_from == LONG_MAX) {
      epoch.bound_off_from = crossing;
    }
  }
  if (address == REG_OUTPUT_MODE || address == REG_STREAM_EVENTS) {
    ND_PUSH(epoch.mode_writes, crossing);
    ND_PUSH(epoch.mode_writes, (long)epoch.registers[REG_OUTPUT_MODE]);
    ND_PUSH(epoch.mode_writes, (long)epoch.registers[REG_STREAM_EVENTS]);
  }
  switch (address) {
    case REG_TRIG_LATENCY:
    case REG_TRIG_WINDOW: {
      nd_settle_t settle;
      memset(&settle, 0, sizeof(settle));
      settle.write = crossing;
      settle.latency = (int)(epoch.registers[REG_TRIG_LATENCY] & 0x3FF);
      settle.window = (int)(epoch.registers[REG_TRIG_WINDOW] & 3) + 1;
      ND_PUSH(epoch.settles, settle);
      break;
    }
    case REG_TRIG_CONTROL:
      ND_PUSH(epoch.self_mode_changes, crossing);
      ND_PUSH(epoch.self_mode_changes, (long)(data & 1));
      break;
    case REG_SERVICE_RATIO:
      ND_PUSH(epoch.ratio_writes, crossing);
      ND_PUSH(epoch.ratio_writes, (long)(data & 0xFF));
      break;
    case REG_INJECT_ROW_MASK:
      epoch.row_mask = data & 0xFF;
      break;
    case REG_INJECT_COL_MASK:
      epoch.col_mask = data & 0xFF;
      break;
    case REG_PIX_WRITE:
      pixel_write(crossing, data);
      break;
    case REG_PIX_READ: {
      int row = (int)(epoch.registers[REG_PIX_ROW] & 0x1FF);
      int pair = (int)(epoch.registers[REG_PIX_PAIR] & 0xFF);
      unsigned value = 0;
      if (row < epoch.rows && 2 * pair + 1 < epoch.cols) {
        int pixel = row * epoch.cols + 2 * pair;
        value = (unsigned)epoch.config[pixel] | (unsigned)epoch.config[pixel + 1] << 8;
      }
      if (pair / 4 < CORE_COLUMNS && !column_enabled_now(pair / 4)) {
        push_disabled_read(crossing, 1, (unsigned)row << 8 | (unsigned)pair);
      } else {
        push_read(crossing, 1, (unsigned)row << 8 | (unsigned)pair, value, 0xFFFF);
      }
      break;
    }
    case REG_CORE_READ: {
      unsigned select = epoch.registers[REG_CORE_SELECT];
      unsigned address20 = (select & 0x3F) << 6 | ((select >> 6) & 0x3F);
      unsigned counter = (data & 3) == 3 ? 2 : data & 3;

      /* Core counters are compared in the scoreboard once the slots are known */
      if ((select & 0x3F) < CORE_COLUMNS && !column_enabled_now((int)(select & 0x3F))) {
        push_disabled_read(crossing, 2 + counter, address20);
      } else {
        push_read(crossing, 2 + counter, address20, 0, 0);
      }
      break;
    }
    case REG_MON_CONTROL:
      if ((data & 1) && !epoch.monitor_cleared) epoch.monitor_clear = crossing;
      if (data & 1) epoch.monitor_cleared = 1;
      if (data & 1) ND_PUSH(epoch.monitor_clears, crossing);
      break;
    default:
      break;
  }
  if (address >= REG_COL_ENABLE_0 && address <= REG_COL_ENABLE_3) {
    for (int column = 0; column < CORE_COLUMNS; column++) {
      nd_column_change_t change = {crossing + WORD_DELAY, column, column_enabled_now(column)};
      ND_PUSH(epoch.column_changes, change);
    }
  }
}

static void execute_command(long crossing) {
  unsigned first = epoch.command_data[0];
  unsigned chip = (first >> 6) & 7;
  unsigned broadcast = (first >> 5) & 1;
  if (chip != epoch.chip_id && !broadcast) return;
  if (epoch.command_code == 5) {
    unsigned address = (first & 0x1F) << 2 | ((epoch.command_data[1] >> 7) & 3);
    unsigned data = (epoch.command_data[1] & 0x7F) << 9 | (epoch.command_data[2] & 0x1FF);
    register_write(crossing, address, data);
  } else if (epoch.command_code == 6) {
    unsigned address = (first & 0x1F) << 2 | ((epoch.command_data[1] >> 7) & 3);
    register_read(crossing, address);
  } else {
    unsigned delay = epoch.command_data[1] & 0x1FF;
    epoch.cal_pending = 1;
    epoch.cal_digital = (int)((first >> 4) & 1);
    epoch.cal_fire = crossing + (delay < 2 ? 2 : (long)delay);
  }
}

static void break_command(long crossing) {
  if (epoch.command_code >= 0) count_monitor(MON_BROKEN_COMMAND, crossing);
  epoch.command_code = -1;
}

/* Lock changes up to and including this crossing */
static void apply_lock(long upto) {
  while (lock_next < lock_changes.size && lock_changes.data[lock_next] <= upto) {
    long crossing = lock_changes.data[lock_next];
    int level = (int)lock_changes.data[lock_next + 1];
    if (lock_level && !level && crossing >= epoch.release) {
      count_monitor(MON_LOCK_LOSS, crossing);
      break_command(crossing);
      epoch.unaligned_from =
          lock_next / 2 < lock_actual.size ? lock_actual.data[lock_next / 2] : crossing;
    }
    lock_level = level;
    lock_next += 2;
  }
}

/* Public interface */

void nd_model_init(int rows, int cols, unsigned chip_id) {
  if (initialized) {
    free_epoch();
    nd_decoder_free(&decoder);
  }
  initialized = 1;
  nd_error_clear();
  memset(&nd_options, 0, sizeof(nd_options));
  nd_decoder_init(&decoder);
  free(disc_level);
  disc_level = calloc((size_t)rows * (size_t)cols, 1);
  lock_actual.size = 0;
  lock_changes.size = 0;
  lock_next = 0;
  lock_level = 1;
  late_strobes.size = 0;
  latest_crossing = 0;
  start_epoch(rows, cols, chip_id, 0, 0);
}

static void close_epoch(long crossing, int cut) {
  apply_lock(crossing);
  if (epoch.cal_pending && epoch.cal_fire <= crossing) fire_injection();
  epoch.end = crossing;
  nd_decoder_parse(&decoder, !cut);
  nd_scoreboard_epoch(&epoch, &decoder, cut);
}

void nd_model_reset(long crossing) {
  seen_crossing(crossing);
  int rows = epoch.rows, cols = epoch.cols, index = epoch.index;
  unsigned chip_id = epoch.chip_id;
  if (!initialized) return;
  close_epoch(crossing, 1);
  nd_decoder_reset(&decoder);
  free_epoch();
  start_epoch(rows, cols, chip_id, index + 1, crossing);

  /* Pixels still high go on into the new epoch */
  for (int pixel = 0; disc_level && pixel < rows * cols; pixel++) {
    if (!disc_level[pixel]) continue;
    nd_pixel_event_t event = {crossing, pixel, 0, 1, 0};
    ND_PUSH(epoch.pixel_events, event);
  }
}

void nd_model_reset_release(long crossing) { epoch.release = crossing; }

void nd_model_lock(long crossing, int lock) { nd_model_lock_exact(crossing, crossing, lock); }

void nd_model_lock_exact(long crossing, long effect, int lock) {
  seen_crossing(crossing);
  ND_PUSH(lock_changes, effect);
  ND_PUSH(lock_changes, (long)(lock != 0));
  ND_PUSH(lock_actual, crossing);
}

/* The testbench tells of a late strobe ahead of time, so its crossing does not count as seen */
void nd_model_strobe_late(long crossing, int cycles) {
  if (cycles < 1 || cycles >= CROSSING_CYCLES) {
    nd_error("crossing %ld: strobe %d cycles late, where 1 to 11 are defined", crossing, cycles);
    return;
  }
  ND_PUSH(late_strobes, crossing);
  ND_PUSH(late_strobes, (long)cycles);
}

void nd_model_symbol(long crossing, unsigned symbol) {
  seen_crossing(crossing);
  unsigned code = (symbol >> 13) & 7;
  unsigned data = (symbol >> 4) & 0x1FF;

  if (crossing < epoch.release) return;
  if (epoch.cal_pending && epoch.cal_fire <= crossing) fire_injection();

  /* The synchronizer shows the level of the crossing before the strobe */
  apply_lock(crossing - 1);
  if (!lock_level) return;
  epoch.symbols_taken++;
  if (epoch.aligned_from == LONG_MAX) epoch.aligned_from = crossing;
  if (epoch.unaligned_from >= 0) {
    ND_PUSH(epoch.unaligned, epoch.unaligned_from);
    ND_PUSH(epoch.unaligned, crossing);
    epoch.unaligned_from = -1;
  }

  if (nd_symbol_crc(symbol >> 4) != (symbol & 0xF)) {
    count_monitor(MON_BAD_CHECK, crossing);
    break_command(crossing);
    return;
  }

  switch (code) {
    case 0:
      if (epoch.command_code < 0) {
        count_monitor(MON_UNEXPECTED_DATA, crossing);
        break;
      }
      epoch.command_data[epoch.command_symbols++] = data;
      if (epoch.command_symbols == epoch.command_length) {
        execute_command(crossing);
        epoch.command_code = -1;
      }
      break;
    case 1:
      for (int bit = 3; bit >= 0; bit--) {
        nd_trigger_t trigger;
        if (!((data >> (5 + bit)) & 1)) continue;
        if (epoch.registers[REG_TRIG_CONTROL] & 1) {
          count_monitor(MON_IGNORED_TRIGGERS, crossing);
          continue;
        }
        memset(&trigger, 0, sizeof(trigger));
        trigger.arrival = crossing;
        trigger.crossing = crossing - 1 - bit;
        trigger.ext_tag = (data & 0x1F) << 2 | (unsigned)bit;
        trigger.bcr = epoch.bcr;
        trigger.item = -1;
        ND_PUSH(epoch.triggers, trigger);
      }
      break;
    case 2:
      epoch.bcr = crossing;
      break;
    case 3:
      ND_PUSH(epoch.ecr, crossing);
      break;
    case 4:
      break;
    default:
      break_command(crossing);
      epoch.command_code = (int)code;
      epoch.command_data[0] = data;
      epoch.command_symbols = 1;
      epoch.command_length = code == 5 ? 3 : 2;
      break;
  }
}

void nd_model_disc(long crossing, int pixel, int value) {
  nd_model_disc_phase(crossing, 0, pixel, value);
}

/* The crossing that a change is sampled in is worked out with the edges, once every late
   strobe is known */
void nd_model_disc_phase(long crossing, int phase, int pixel, int value) {
  nd_pixel_event_t event = {crossing, pixel, 0, value != 0, phase};
  seen_crossing(crossing);
  if (pixel < 0 || pixel >= epoch.rows * epoch.cols) {
    nd_error("disc change for pixel %d outside the %d x %d matrix", pixel, epoch.rows, epoch.cols);
    return;
  }
  if (phase < 0 || phase >= 2 * CROSSING_CYCLES) {
    nd_error("crossing %ld: disc change of pixel %d at phase %d", crossing, pixel, phase);
    return;
  }
  ND_PUSH(epoch.pixel_events, event);
  disc_level[pixel] = (unsigned char)(value != 0);
}

void nd_model_inject_seen(long crossing, int pixel) {
  seen_crossing(crossing);
  nd_injection_t injection = {crossing, pixel};
  ND_PUSH(epoch.injections_seen, injection);
}

void nd_model_frame(int lane, unsigned sync, unsigned long long payload, long crossing) {
  seen_crossing(crossing);
  nd_decoder_frame(&decoder, lane, sync, payload, crossing);
}

int nd_model_finish(void) {
  if (!initialized) {
    printf("nd_model: finish without init\n");
    return 1;
  }
  close_epoch(latest_crossing + 1, 0);
  nd_scoreboard_final();
  printf("nd_model: %ld checks, %ld errors\n", nd_check_count(), nd_error_count());
  return (int)nd_error_count();
}

long nd_model_checks(void) { return nd_check_count(); }

void nd_model_stats(FILE *out) { nd_scoreboard_stats(out); }

void nd_model_report(void) { nd_scoreboard_stats(stdout); }

void nd_model_trim(long crossing, int pixel, unsigned value) {
  unsigned expected, before;
  long written;
  seen_crossing(crossing);
  if (crossing < epoch.release) return;
  if (pixel < 0 || pixel >= epoch.rows * epoch.cols) {
    nd_error("trim_o of pixel %d outside the %d x %d matrix", pixel, epoch.rows, epoch.cols);
    return;
  }
  expected = epoch.config[pixel] & 0xFu;
  before = epoch.config_before[pixel] & 0xFu;
  written = epoch.config_written[pixel];
  nd_check();

  /* trim_o follows a write from the end of the crossing of its word */
  if (written != LONG_MIN && crossing < written) expected = before;
  if (value == expected) return;
  nd_error("crossing %ld: trim_o of pixel %d (row %d col %d) is %u, expected %u", crossing, pixel,
           pixel / epoch.cols, pixel % epoch.cols, value, expected);
}

nd_options_t nd_options;

void nd_model_option(const char *name, long value) {
  int counter;
  if (strcmp(name, "no_timeouts") == 0) {
    nd_options.no_timeouts = value != 0;
  } else if (strcmp(name, "status_held_floor") == 0) {
    nd_options.status_held_floor = value;
  } else if (strcmp(name, "overtake_floor") == 0) {
    nd_options.overtake_floor = value;
  } else if (strcmp(name, "exact_counters") == 0) {
    nd_options.exact_counters = value != 0;
  } else if (strcmp(name, "drop_balance") == 0) {
    nd_options.drop_balance = value != 0;
  } else if (strcmp(name, "settled_drops") == 0) {
    nd_options.settled_drops = value != 0;
  } else if (strcmp(name, "free_service_positions") == 0) {
    nd_options.free_service_positions = value != 0;
  } else if (sscanf(name, "counter_floor_%d", &counter) == 1 && counter >= 0 &&
             counter < ND_MONITORS) {
    nd_options.counter_floor[counter] = value;
  } else {
    nd_error("unknown model option '%s'", name);
  }
}

void nd_model_upset(long crossing, int column) {
  seen_crossing(crossing);
  ND_PUSH(epoch.upsets, crossing);
  ND_PUSH(epoch.upsets, (long)column);
}

void nd_model_register_upset(long crossing) {
  seen_crossing(crossing);
  count_monitor(MON_TMR_CORRECTIONS, crossing);
}

long nd_model_column_change_after(const nd_epoch_t *state, int column, long from, int *enable) {
  int level = 1;
  for (long i = 0; i < state->column_changes.size; i++) {
    const nd_column_change_t *change = &state->column_changes.data[i];
    if (change->column != column) continue;
    if (change->enable != level && change->crossing >= from) {
      if (enable) *enable = change->enable;
      return change->crossing;
    }
    level = change->enable;
  }
  return LONG_MAX;
}

unsigned nd_model_make_symbol(unsigned code, unsigned data) {
  unsigned bits = (code & 7) << 9 | (data & 0x1FF);
  return bits << 4 | nd_symbol_crc(bits);
}

/* Cycles and crossing edges */

/* Cycles count from phase 0 of crossing 0 on the testbench's grid. A late strobe makes the
   crossing before it longer by its delay. */
static long crossing_start(long crossing) {
  long cycle = CROSSING_CYCLES * crossing;
  for (long i = 0; i + 1 < late_strobes.size; i += 2) {
    if (late_strobes.data[i] <= crossing) cycle += late_strobes.data[i + 1];
  }
  return cycle;
}

/* The cycle that ends at the crossing edge, the last of the crossing's fine window. The edges
   of a late strobe's crossing s, and of s+1 from 4 cycles late on, left with strobes of the
   old grid, so they keep its place. */
static long edge_cycle(long crossing) {
  long cycle = crossing_start(crossing) + SAMPLE_PHASE;
  for (long i = 0; i + 1 < late_strobes.size; i += 2) {
    long late = late_strobes.data[i], cycles = late_strobes.data[i + 1];
    if (crossing == late || (crossing == late + 1 && cycles >= 4)) cycle -= cycles;
  }
  return cycle;
}

/* The first crossing whose edge samples a cycle */
static long sampling_crossing(long cycle) {
  long crossing = (cycle - SAMPLE_PHASE) / CROSSING_CYCLES;
  while (edge_cycle(crossing) < cycle) crossing++;
  while (edge_cycle(crossing - 1) >= cycle) crossing--;
  return crossing;
}

static long event_cycle(const nd_pixel_event_t *event) {
  if (event->kind == 0) return crossing_start(event->crossing) + event->phase;
  return edge_cycle(event->crossing - 1) + 1 + event->phase;
}

/* Leading edges from the discriminator, forcing and masking */

/* Sort keys kept beside each other, which is much faster to sort than indices */
typedef struct {
  long cycle;
  long index;
  int pixel;
} event_key_t;

static int compare_event_key(const void *a, const void *b) {
  const event_key_t *x = a, *y = b;
  if (x->pixel != y->pixel) return x->pixel < y->pixel ? -1 : 1;
  if (x->cycle != y->cycle) return x->cycle < y->cycle ? -1 : 1;
  return x->index < y->index ? -1 : x->index > y->index;
}

static int column_enabled_at(const nd_epoch_t *state, int column, long crossing) {
  int enabled = 1;
  for (long i = 0; i < state->column_changes.size; i++) {
    const nd_column_change_t *change = &state->column_changes.data[i];
    if (change->column == column && change->crossing <= crossing) enabled = change->enable;
  }
  return enabled;
}

static int edge_uncertain(const nd_epoch_t *state, long crossing) {
  if (crossing <= state->aligned_from) return 1;
  for (long i = 0; i + 1 < state->unaligned.size; i += 2) {
    if (crossing >= state->unaligned.data[i] && crossing <= state->unaligned.data[i + 1]) return 1;
  }
  return 0;
}

static void add_edge(nd_epoch_t *state, int pixel, long start, long stop, int cut, int fine) {
  nd_edge_t edge;
  int row = pixel / state->cols, col = pixel % state->cols;
  int column = col / 8;
  long length = stop - start;
  edge.pixel = pixel;
  edge.crossing = start;
  edge.tot = length > 15 ? 15 : (int)length;
  edge.uncertain = edge_uncertain(state, start) || (cut && length < 15);
  edge.region = (row / 2) * (state->cols / 2) + col / 2;
  edge.fine = fine;
  edge.fine_known = !edge_uncertain(state, start);
  /* The pixels first sample two crossings after the first strobe, and the crossing before
     only as the earlier level, so a pixel already high then gives no edge */
  if (state->aligned_from != LONG_MAX && start < state->aligned_from + FIRST_SAMPLED) return;
  if (!column_enabled_at(state, column, start)) return;
  ND_PUSH(state->edges, edge);
}

/* Fine value of a leading edge whose last rise came in this cycle */
static int fine_value(long crossing, long rise, int config) {
  long window_start = edge_cycle(crossing - 1) + 1;
  long value = rise - window_start;
  if (!((config >> 7) & 1)) return -1;
  if (edge_cycle(crossing) - window_start != CROSSING_CYCLES - 1) return -1;
  if (value < 0 || value >= CROSSING_CYCLES) {
    nd_error("crossing %ld: leading edge whose last rise is window cycle %ld", crossing, value);
    return -1;
  }
  return (int)value;
}

/* Hit-OR intervals, used for self triggers */
static ND_VEC(long) hitor_intervals;

/*
 * Every pixel's events are taken in cycle order, and each crossing's are those up to its
 * edge. The level counts at crossing level only where it stands at the edge, and between
 * edges only for the cycle of the last rise.
 */
void nd_model_edges(nd_epoch_t *state) {
  const nd_pixel_event_t *events = state->pixel_events.data;
  long count = state->pixel_events.size;
  event_key_t *keys = malloc((size_t)(count + 1) * sizeof(event_key_t));
  long i = 0;
  hitor_intervals.size = 0;
  for (long j = 0; j < count; j++) {
    keys[j].cycle = event_cycle(&events[j]);
    keys[j].index = j;
    keys[j].pixel = events[j].pixel;
    if (events[j].kind == 0 && events[j].phase >= CROSSING_CYCLES &&
        events[j].phase >= crossing_start(events[j].crossing + 1) -
                               crossing_start(events[j].crossing)) {
      nd_error("crossing %ld: disc change of pixel %d at phase %d, beyond the end of the crossing",
               events[j].crossing, events[j].pixel, events[j].phase);
    }
  }
  if (count > 1) qsort(keys, (size_t)count, sizeof(event_key_t), compare_event_key);

  while (i < count) {
    int pixel = keys[i].pixel;
    int disc = 0, forced = 0, config = 0, level = 0, cycle_level = 0;
    long high_from = 0, rise = LONG_MIN;
    int hitor_config = 0, high_fine = -1;
    while (i < count && keys[i].pixel == pixel) {
      long crossing = sampling_crossing(keys[i].cycle);
      long edge = edge_cycle(crossing);
      int next;

      /* Cycles of this crossing's window, each with all of its events */
      while (i < count && keys[i].pixel == pixel) {
        long cycle = keys[i].cycle;
        int now;
        if (cycle > edge) break;
        while (i < count && keys[i].pixel == pixel && keys[i].cycle == cycle) {
          const nd_pixel_event_t *event = &events[keys[i].index];
          if (event->kind == 0) disc = event->value;
          if (event->kind == 1) forced++;
          if (event->kind == 2) forced--;
          if (event->kind == 3) config = event->value;
          i++;
        }
        now = (disc || forced > 0) && !((config >> 4) & 1);
        if (now && !cycle_level) rise = cycle;
        cycle_level = now;
      }

      next = cycle_level;
      if (next && !level) {
        high_from = crossing;
        hitor_config = config;
        high_fine = fine_value(crossing, rise, config);
      } else if (!next && level) {
        add_edge(state, pixel, high_from, crossing, 0, high_fine);
        if ((hitor_config >> 6) & 1 && column_enabled_at(state, pixel % state->cols / 8, high_from)) {
          ND_PUSH(hitor_intervals, high_from);
          ND_PUSH(hitor_intervals, crossing);
        }
      }
      level = next;
    }
    if (level) {
      add_edge(state, pixel, high_from, state->end, 1, high_fine);
      if ((hitor_config >> 6) & 1 && column_enabled_at(state, pixel % state->cols / 8, high_from)) {
        ND_PUSH(hitor_intervals, high_from);
        ND_PUSH(hitor_intervals, state->end);
      }
    }
  }
  free(keys);
}

static int compare_interval(const void *a, const void *b) {
  const long *x = a, *y = b;
  return x[0] < y[0] ? -1 : x[0] > y[0];
}

static int self_mode_at(const nd_epoch_t *state, long crossing) {
  int mode = 0;
  for (long i = 0; i + 1 < state->self_mode_changes.size; i += 2) {
    if (state->self_mode_changes.data[i] < crossing) mode = (int)state->self_mode_changes.data[i + 1];
  }
  return mode;
}

static int compare_arrival(const void *a, const void *b) {
  const nd_trigger_t *x = a, *y = b;
  if (x->arrival != y->arrival) return x->arrival < y->arrival ? -1 : 1;
  return x->crossing < y->crossing ? -1 : x->crossing > y->crossing;
}

/* Self triggers from rising edges of the global hit-OR, then L1IDs in table order */
void nd_model_self_triggers(nd_epoch_t *state) {
  long pairs = hitor_intervals.size / 2;
  long merged_end = LONG_MIN;
  unsigned self_count = 0;
  long ecr_index = 0;
  unsigned l1id = 0;
  if (pairs > 1) qsort(hitor_intervals.data, (size_t)pairs, 2 * sizeof(long), compare_interval);
  for (long i = 0; i < pairs; i++) {
    long start = hitor_intervals.data[2 * i], stop = hitor_intervals.data[2 * i + 1];
    if (start > merged_end) {
      int latency, window;
      if (self_mode_at(state, start + HIT_OR_DELAY)) {
        nd_trigger_t trigger;
        memset(&trigger, 0, sizeof(trigger));
        nd_model_params_at(state, start, &latency, &window);
        trigger.arrival = start + HIT_OR_DELAY;
        trigger.crossing = start + latency + window - 1;
        trigger.self = 1;
        trigger.ext_tag = self_count & 0x7F;
        trigger.item = -1;
        trigger.bcr = LONG_MIN;
        ND_PUSH(state->triggers, trigger);
        self_count++;
      }
    }
    if (stop > merged_end) merged_end = stop;
  }
  if (state->triggers.size > 1)
    qsort(state->triggers.data, (size_t)state->triggers.size, sizeof(nd_trigger_t), compare_arrival);

  /* L1ID counts in table order; an ECR before the arrival restarts it */
  for (long i = 0; i < state->triggers.size; i++) {
    nd_trigger_t *trigger = &state->triggers.data[i];
    int restart = 0;
    while (ecr_index < state->ecr.size && state->ecr.data[ecr_index] < trigger->arrival) {
      ecr_index++;
      restart = 1;
    }
    if (restart) l1id = 0;
    trigger->l1id = l1id & 0xFF;
    l1id++;
    nd_model_params_at(state, trigger->arrival, &trigger->latency, &trigger->window);
  }
}

/* Region slots: which groups were stored, which lost */

static int compare_edge(const void *a, const void *b) {
  const nd_edge_t *x = a, *y = b;
  if (x->region != y->region) return x->region < y->region ? -1 : 1;
  if (x->crossing != y->crossing) return x->crossing < y->crossing ? -1 : 1;
  return x->pixel - y->pixel;
}

typedef struct {
  long window_low;
  long trigger;
} window_t;

static int compare_window(const void *a, const void *b) {
  const window_t *x = a, *y = b;
  if (x->window_low != y->window_low) return x->window_low < y->window_low ? -1 : 1;
  return x->trigger < y->trigger ? -1 : x->trigger > y->trigger;
}

/* Hits of one pixel in an event; two slots of a region can send the same pixel twice */
static int event_pixel_hits(const nd_item_t *item, int row, int col) {
  long low = 0, high = item->hits.size;
  int hits = 0;
  while (low < high) {
    long middle = (low + high) / 2;
    const nd_hit_t *hit = &item->hits.data[middle];
    if (hit->row < row || (hit->row == row && hit->col < col)) {
      low = middle + 1;
    } else {
      high = middle;
    }
  }
  for (; low < item->hits.size && item->hits.data[low].row == row && item->hits.data[low].col == col;
       low++)
    hits++;
  return hits;
}

/* Leading edges of one pixel within a trigger window, found around an edge of its region */
static int window_pixel_edges(const nd_epoch_t *state, long index, const nd_trigger_t *trigger) {
  const nd_edge_t *edge = &state->edges.data[index];
  int edges = 0;
  for (long k = index; k >= 0; k--) {
    const nd_edge_t *other = &state->edges.data[k];
    if (other->region != edge->region || other->crossing < trigger->window_low) break;
    if (other->pixel == edge->pixel && other->crossing <= trigger->window_high) edges++;
  }
  for (long k = index + 1; k < state->edges.size; k++) {
    const nd_edge_t *other = &state->edges.data[k];
    if (other->region != edge->region || other->crossing > trigger->window_high) break;
    if (other->pixel == edge->pixel && other->crossing >= trigger->window_low) edges++;
  }
  return edges;
}

static int event_has_timeout(const nd_item_t *item, int column) {
  for (long i = 0; i < item->timeouts.size; i++) {
    if (item->timeouts.data[i] == column) return 1;
  }
  return 0;
}

/* A slot of a tag that its column timed out on is held until the late done marker passes
   its core or a resync drops it. Both have happened once a later event takes that column's
   done marker on time, unless an enable change of the column explains that event. */
static long timed_out_release(const nd_epoch_t *state, const nd_decoder_t *source, long index,
                              int column) {
  long arrival = state->triggers.data[index].arrival;
  for (long j = index + 1; j < state->triggers.size; j++) {
    const nd_trigger_t *later = &state->triggers.data[j];
    const nd_item_t *item;
    if (!later->accepted || later->item < 0) continue;
    item = &source->items.data[later->item];
    if (nd_model_column_change_after(state, column, arrival - COLUMN_REACH, NULL) <=
        item->last_crossing)
      break;
    if (!event_has_timeout(item, column)) return item->last_crossing;
  }
  return LONG_MAX / 4;
}

/* The disable write of a column that is off at some time from a trigger's arrival to the end
   of its event, LONG_MIN without one */
static long disabled_during(const nd_epoch_t *state, const nd_trigger_t *trigger,
                            const nd_item_t *item, int column) {
  int enable = 1;
  long change = nd_model_column_change_after(state, column, LONG_MIN, &enable);
  while (change != LONG_MAX && change <= item->last_crossing) {
    if (!enable) {
      long on = nd_model_column_change_after(state, column, change + 1, NULL);
      if (on == LONG_MAX || on + COLUMN_REACH > trigger->arrival) return change;
    }
    change = nd_model_column_change_after(state, column, change + 1, &enable);
  }
  return LONG_MIN;
}

void nd_model_groups(nd_epoch_t *state, nd_decoder_t *source) {
  window_t *windows;
  long window_count = 0;
  long occupants_size = 0;
  struct {
    long min_end, max_end;
    int sure;
  } occupants[256];

  if (state->edges.size > 1)
    qsort(state->edges.data, (size_t)state->edges.size, sizeof(nd_edge_t), compare_edge);
  windows = malloc((size_t)(state->triggers.size + 1) * sizeof(window_t));
  for (long j = 0; j < state->triggers.size; j++) {
    nd_trigger_t *trigger = &state->triggers.data[j];
    trigger->window_low = trigger->crossing - trigger->latency - trigger->window + 1;
    trigger->window_high = trigger->crossing - trigger->latency;
    if (!trigger->accepted) continue;
    windows[window_count].window_low = trigger->window_low;
    windows[window_count].trigger = j;
    window_count++;
  }
  if (window_count > 1) qsort(windows, (size_t)window_count, sizeof(window_t), compare_window);

  for (long i = 0; i < state->edges.size;) {
    nd_group_t group;
    long low = 0, high = window_count;
    long readout = LONG_MIN, disabled = LONG_MIN;
    int min_count = 0, max_count = 0, present = 0, absent = 0;
    int latency, window, uncertain, d_min, d_max, column;
    memset(&group, 0, sizeof(group));
    group.region = state->edges.data[i].region;
    group.crossing = state->edges.data[i].crossing;
    group.first_edge = i;
    column = (state->edges.data[i].pixel % state->cols) / 8;
    while (i < state->edges.size && state->edges.data[i].region == group.region &&
           state->edges.data[i].crossing == group.crossing) {
      group.edge_count++;
      i++;
    }
    if (state->groups.size == 0 || state->groups.data[state->groups.size - 1].region != group.region) {
      occupants_size = 0;
    }

    /* Triggers whose window holds the crossing */
    while (low < high) {
      long middle = (low + high) / 2;
      if (windows[middle].window_low < group.crossing - 3) {
        low = middle + 1;
      } else {
        high = middle;
      }
    }
    group.first_select = state->selects.size;
    for (long w = low; w < window_count && windows[w].window_low <= group.crossing; w++) {
      nd_trigger_t *trigger = &state->triggers.data[windows[w].trigger];
      const nd_item_t *item;
      int seen = 0, ambiguous = 0;
      if (trigger->window_high < group.crossing) continue;
      ND_PUSH(state->selects, windows[w].trigger);
      group.select_count++;
      item = &source->items.data[trigger->item];
      if (item->last_crossing > readout) readout = item->last_crossing;
      if (event_has_timeout(item, column)) {
        long release = timed_out_release(state, source, windows[w].trigger, column);
        if (release > readout) readout = release;
      }
      {
        long disable = disabled_during(state, trigger, item, column);
        if (disable > disabled) disabled = disable;
      }

      /* A pixel with leading edges in several crossings of the window shows this group
         only if the event holds a hit for every one of them */
      for (int e = 0; e < group.edge_count; e++) {
        int pixel = state->edges.data[group.first_edge + e].pixel;
        int hits = event_pixel_hits(item, pixel / state->cols, pixel % state->cols);
        if (hits == 0) continue;
        if (hits >= window_pixel_edges(state, group.first_edge + e, trigger)) {
          seen = 1;
        } else {
          ambiguous = 1;
        }
      }
      if (seen) {
        present = 1;
      } else if (!ambiguous && !event_has_timeout(item, column)) {
        absent = 1;
      }
      ND_PUSH(state->select_seen, seen ? 1 : ambiguous ? 2 : 0);
    }

    /* Slot lifetime bounds */
    uncertain = nd_model_params_at(state, group.crossing, &latency, &window);
    d_min = d_max = latency + window - 1 + DECIDE_DELAY;
    if (uncertain) {
      for (long s = 0; s < state->settles.size; s++) {
        int d = state->settles.data[s].latency + state->settles.data[s].window - 1 + DECIDE_DELAY;
        if (d < d_min) d_min = d;
        if (d > d_max) d_max = d;
      }
      if (500 + DECIDE_DELAY < d_min) d_min = 500 + DECIDE_DELAY;
      if (1000 + 3 + DECIDE_DELAY > d_max) d_max = 1000 + 3 + DECIDE_DELAY;
    }
    group.min_end = group.crossing + d_min;
    group.max_end = group.crossing + d_max;
    for (long s = 0; s < state->settles.size; s++) {
      const nd_settle_t *settle = &state->settles.data[s];
      if (settle->apply_low < group.max_end && settle->apply_high >= group.crossing) {
        group.min_end = group.crossing + 1;
      }
    }
    if (group.select_count > 0 && readout + 1 > group.max_end) group.max_end = readout + 1;

    /* A disabled column gathers nothing. Its cores drop a matched slot at the first edge at
       which they see the disable, or at the edge after its decision, which comes as usual. */
    if (disabled != LONG_MIN) {
      long drop = group.crossing + d_max > disabled + COLUMN_REACH ? group.crossing + d_max
                                                                   : disabled + COLUMN_REACH;
      if (drop + 2 > group.max_end) group.max_end = drop + 2;
    }

    /* Occupied slots in this crossing */
    {
      long kept = 0;
      for (long o = 0; o < occupants_size; o++) {
        if (occupants[o].max_end <= group.crossing) continue;
        occupants[kept++] = occupants[o];
        max_count++;
        if (occupants[o].sure && occupants[o].min_end > group.crossing) min_count++;
      }
      occupants_size = kept;
    }
    if (max_count < 8) {
      group.status = ND_GROUP_STORED;
      group.forced = 1;
    } else if (min_count >= 8) {
      group.status = ND_GROUP_LOST;
      group.forced = 1;
    } else if (present) {
      group.status = ND_GROUP_STORED;
    } else if (absent) {
      group.status = ND_GROUP_LOST;
    } else {
      group.status = ND_GROUP_UNKNOWN;
    }
    if (group.status != ND_GROUP_LOST && occupants_size < 256) {
      occupants[occupants_size].min_end = group.min_end;
      occupants[occupants_size].max_end = group.max_end;
      occupants[occupants_size].sure = group.status == ND_GROUP_STORED;
      occupants_size++;
    }
    ND_PUSH(state->groups, group);
  }
  free(windows);
}
