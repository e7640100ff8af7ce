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
  REG_MERGE_CONTROL = 0x18,
  REG_DATA_PACE = 0x19,
  REG_MONITOR_LAST = 0x3E,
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

/* Cycles from the crossing edge of h to the hit-OR of h at the trigger unit. That is phase 2
   of h+2 on the grid, but around a late strobe it can fall in phase 0 of the command's
   crossing, ahead of a BCR or ECR there, or in the long crossing before it. */
enum { HIT_OR_CYCLES = 18 };
enum { LATENCY_MIN = 16, LATENCY_MAX = 1000 };

/* Cycles of a crossing, the port phase that ends at its crossing edge, and the last window
   cycle a fine phase can name */
enum { CROSSING_CYCLES = 12, SAMPLE_PHASE = 8, FINE_PHASE_LAST = 11 };


/* Crossings around a column enable write in which a leading edge may or may not be taken */
enum { COLUMN_REACH = 16 };

/* Read-write registers and the bits they define */
static const unsigned field_mask[REG_INJECT_COL_MASK + 1] = {
    [REG_TRIG_LATENCY] = 0x03FF,  [REG_TRIG_WINDOW] = 0x0003,     [REG_TRIG_CONTROL] = 0x0001,
    [REG_OUTPUT_MODE] = 0x07FF,   [REG_STREAM_EVENTS] = 0x00FF,   [REG_SERVICE_RATIO] = 0x00FF,
    [REG_BUILD_TIMEOUT] = 0xFFFF, [REG_RESYNC_BOUND] = 0xFFFF,    [REG_COL_ENABLE_0] = 0xFFFF,
    [REG_COL_ENABLE_0 + 1] = 0xFFFF, [REG_COL_ENABLE_0 + 2] = 0xFFFF, [REG_COL_ENABLE_3] = 0x0003,
    [REG_CAL_CONTROL] = 0x01FF,   [REG_INJECT_ROW_MASK] = 0x00FF, [REG_INJECT_COL_MASK] = 0x00FF,
};

/* Every chip's state, and the chip that the current call works on */
static nd_model_t chips[ND_CHIPS];
static nd_model_t *model = &chips[0];
nd_options_t *nd_options = &chips[0].options;

static void seen_crossing(long crossing) {
  if (crossing > model->latest_crossing) model->latest_crossing = crossing;
}

static long monitor_count(int counter, long before) {
  long count = 0;
  for (long i = 0; i < model->epoch.counted[counter].size; i++) {
    if (model->epoch.counted[counter].data[i] < before) count++;
  }
  return count;
}

static void count_monitor(int counter, long crossing) { ND_PUSH(model->epoch.counted[counter], crossing); }

/* Epochs */

static void free_epoch(void) {
  free(model->epoch.config);
  free(model->epoch.config_written);
  free(model->epoch.config_before);
  ND_FREE(model->epoch.pixel_events);
  ND_FREE(model->epoch.column_changes);
  ND_FREE(model->epoch.triggers);
  ND_FREE(model->epoch.ecr);
  ND_FREE(model->epoch.bcrs);
  ND_FREE(model->epoch.drain_bounds);
  ND_FREE(model->epoch.settles);
  ND_FREE(model->epoch.self_mode_changes);
  ND_FREE(model->epoch.reads);
  ND_FREE(model->epoch.injections_expected);
  ND_FREE(model->epoch.injections_seen);
  ND_FREE(model->epoch.unaligned);
  ND_FREE(model->epoch.upsets);
  for (int k = 0; k < ND_MONITORS_ALL; k++) ND_FREE(model->epoch.counted[k]);
  ND_FREE(model->epoch.merge_writes);
  ND_FREE(model->epoch.pace_writes);
  for (int k = 0; k < ND_INPUTS; k++) {
    ND_FREE(model->epoch.inputs[k]);
    ND_FREE(model->epoch.input_locks[k]);
  }
  ND_FREE(model->epoch.edges);
  ND_FREE(model->epoch.groups);
  ND_FREE(model->epoch.selects);
  ND_FREE(model->epoch.select_seen);
  ND_FREE(model->epoch.expects);
  ND_FREE(model->epoch.mode_writes);
  ND_FREE(model->epoch.ratio_writes);
  ND_FREE(model->epoch.monitor_clears);
}

static void start_epoch(int rows, int cols, unsigned chip_id, int index, long crossing) {
  memset(&model->epoch, 0, sizeof(model->epoch));
  model->epoch.rows = rows;
  model->epoch.cols = cols;
  model->epoch.chip_id = chip_id & 7;
  model->epoch.index = index;
  model->epoch.start = crossing;
  model->epoch.release = crossing;
  model->epoch.aligned_from = LONG_MAX;
  model->epoch.end = LONG_MAX;
  model->epoch.config = calloc((size_t)rows * (size_t)cols, 1);
  model->epoch.config_before = calloc((size_t)rows * (size_t)cols, 1);
  model->epoch.config_written = malloc((size_t)rows * (size_t)cols * sizeof(long));
  for (long p = 0; p < (long)rows * cols; p++) model->epoch.config_written[p] = LONG_MIN;
  model->epoch.registers[REG_CHIP_INFO] = 0x0100 | model->epoch.chip_id;
  model->epoch.registers[REG_TRIG_LATENCY] = 500;
  model->epoch.registers[REG_OUTPUT_MODE] = 0x0060;
  model->epoch.registers[REG_STREAM_EVENTS] = 16;
  model->epoch.registers[REG_SERVICE_RATIO] = 50;
  model->epoch.registers[REG_BUILD_TIMEOUT] = 4095;
  model->epoch.registers[REG_RESYNC_BOUND] = 1024;
  model->epoch.registers[REG_COL_ENABLE_0] = 0xFFFF;
  model->epoch.registers[REG_COL_ENABLE_0 + 1] = 0xFFFF;
  model->epoch.registers[REG_COL_ENABLE_0 + 2] = 0xFFFF;
  model->epoch.registers[REG_COL_ENABLE_3] = 0x0003;
  model->epoch.registers[REG_CAL_CONTROL] = 0x0001;
  model->epoch.registers[REG_INJECT_ROW_MASK] = 0x00FF;
  model->epoch.registers[REG_INJECT_COL_MASK] = 0x00FF;
  model->epoch.row_mask = 0xFF;
  model->epoch.col_mask = 0xFF;
  model->epoch.command_code = -1;
  model->epoch.bcr = LONG_MIN;
  model->epoch.unaligned_from = -1;
  model->epoch.monitor_clear = LONG_MAX;
  model->epoch.bound_off_from = LONG_MAX;
  memset(model->monitor_holding, 0, sizeof(model->monitor_holding));

  /* Input lock levels go on across resets, and the descramblers start from ones */
  for (int k = 0; k < ND_INPUTS; k++) {
    ND_PUSH(model->epoch.input_locks[k], crossing);
    ND_PUSH(model->epoch.input_locks[k], (long)model->input_lock[k]);
    model->input_scrambler[k] = (1ULL << 58) - 1;
  }
}

/* Column enables and parameters */

static int column_enabled_now(int column) {
  return (model->epoch.registers[REG_COL_ENABLE_0 + column / 16] >> (column % 16)) & 1;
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
  long word = model->epoch.config_written[pixel];
  if (word != LONG_MIN && word + 2 > model->epoch.cal_fire) return model->epoch.config_before[pixel];
  return model->epoch.config[pixel];
}

static void fire_injection(void) {
  int width = (int)(model->epoch.registers[REG_CAL_CONTROL] & 0xF);
  int fine_phase = (int)((model->epoch.registers[REG_CAL_CONTROL] >> 5) & 0xF);
  if (width == 0) width = 1;
  if (fine_phase > FINE_PHASE_LAST) fine_phase = FINE_PHASE_LAST;
  for (int row = 0; row < model->epoch.rows; row++) {
    if (!((model->epoch.row_mask >> (row % 8)) & 1)) continue;
    for (int col = 0; col < model->epoch.cols; col++) {
      int pixel = row * model->epoch.cols + col;
      if (!((model->epoch.col_mask >> (col % 8)) & 1)) continue;
      if (!((injection_config(pixel) >> 5) & 1)) continue;
      if (model->epoch.cal_digital) {
        nd_pixel_event_t start = {model->epoch.cal_fire, pixel, 1, 0, fine_phase};
        nd_pixel_event_t end = {model->epoch.cal_fire + width, pixel, 2, 0, 0};
        ND_PUSH(model->epoch.pixel_events, start);
        ND_PUSH(model->epoch.pixel_events, end);
      } else {
        nd_injection_t injection = {model->epoch.cal_fire - 1, pixel, model->epoch.cal_fire, -1, -1, -1};
        ND_PUSH(model->epoch.injections_expected, injection);
      }
    }
  }
  if ((model->epoch.registers[REG_CAL_CONTROL] >> 4) & 1) {
    model->epoch.row_mask = ((model->epoch.row_mask << 1) | (model->epoch.row_mask >> 7)) & 0xFF;
  }
  model->epoch.cal_pending = 0;
}

/* Register commands */

/* The write goes into the broadcast word two crossings later, or three when that word
   carries an injection. Hits up to the word's crossing see the old byte. */
static void pixel_write(long crossing, unsigned data) {
  long word = crossing + WORD_DELAY;
  long apply;
  int row = (int)(model->epoch.registers[REG_PIX_ROW] & 0x1FF);
  int pair = (int)(model->epoch.registers[REG_PIX_PAIR] & 0xFF);
  int all_rows = (int)((model->epoch.registers[REG_PIX_PAIR] >> 15) & 1);
  if (model->epoch.cal_pending && model->epoch.cal_fire == word) word++;
  apply = word + 1;
  for (int r = all_rows ? 0 : row; r < (all_rows ? model->epoch.rows : row + 1); r++) {
    for (int j = 0; j < 2; j++) {
      int col = 2 * pair + j;
      unsigned char value = (unsigned char)((data >> (8 * j)) & 0xFF);
      int pixel;
      if (r >= model->epoch.rows || col >= model->epoch.cols) continue;
      pixel = r * model->epoch.cols + col;
      /* Only the mask, hit-OR and fine enables change what the pixel sends */
      if (((model->epoch.config[pixel] ^ value) & 0xD0) != 0) {
        nd_pixel_event_t event = {apply, pixel, 3, value, 0};
        ND_PUSH(model->epoch.pixel_events, event);
      }
      model->epoch.config_before[pixel] = model->epoch.config[pixel];
      model->epoch.config_written[pixel] = word;
      model->epoch.config[pixel] = value;
    }
  }
}

static void push_read(long crossing, unsigned source, unsigned address, unsigned data,
                      unsigned mask) {
  nd_readback_t read = {.crossing = crossing, .source = source, .address = address,
                        .data = data & mask, .mask = mask};
  ND_PUSH(model->epoch.reads, read);
}

/* A matrix read of a disabled column or of an address outside the matrix never reaches the
   matrix. It counts READBACK_DROPPED within 16 cycles of its strobe, so before the next
   crossing ends. */
static void push_disabled_read(long crossing, unsigned source, unsigned address) {
  nd_readback_t read = {.crossing = crossing, .source = source, .address = address,
                        .dropped = 1, .proof = crossing + 1, .disabled = 1};
  ND_PUSH(model->epoch.reads, read);
  model->epoch.disabled_reads++;
}

static void register_read(long crossing, unsigned address) {
  unsigned data = 0, mask = 0xFFFF;
  if (address <= REG_INJECT_COL_MASK) {
    data = model->epoch.registers[address];
    mask = address == REG_CHIP_INFO ? 0xFFFF : field_mask[address];
  } else if (address == REG_PIX_ROW) {
    data = model->epoch.registers[address];
    mask = 0x01FF;
  } else if (address == REG_PIX_PAIR) {
    data = model->epoch.registers[address];
    mask = 0x80FF;
  } else if (address == REG_CORE_SELECT) {
    data = model->epoch.registers[address];
    mask = 0x0FFF;
  } else if (address == REG_MERGE_CONTROL) {
    data = model->epoch.registers[address];
    mask = 0x01FF;
  } else if (address == REG_DATA_PACE) {
    data = model->epoch.registers[address];
    mask = 0x000F;
  } else if (address == REG_STATUS) {
    mask = 0;
  } else if ((address >= REG_MONITOR_BASE && address < REG_MONITOR_BASE + 2 * (ND_MONITORS_ALL - 1)) ||
             address == REG_MONITOR_LAST || address == REG_MONITOR_LAST + 1) {
    /* Counter 32 would be at 0x80, past the 7-bit address, so it sits at 0x3E */
    int counter = address >= REG_MONITOR_BASE ? (int)(address - REG_MONITOR_BASE) / 2
                                              : ND_MONITORS_ALL - 1;
    int high = (int)(address & 1);
    int exact = counter == MON_BAD_CHECK || counter == MON_BROKEN_COMMAND ||
                counter == MON_UNEXPECTED_DATA || counter == MON_LOCK_LOSS ||
                counter == MON_TMR_CORRECTIONS || counter == MON_IGNORED_TRIGGERS;
    unsigned long value = (unsigned long)monitor_count(counter, crossing);
    if (!high) {
      model->monitor_holding[counter] = (unsigned)(value >> 16) & 0xFFFF;
      data = (unsigned)value & 0xFFFF;
    } else {
      data = model->monitor_holding[counter];
    }
    mask = exact && !model->epoch.monitor_cleared ? 0xFFFF : 0;
  }
  push_read(crossing, 0, address, data, mask);
}

static void register_write(long crossing, unsigned address, unsigned data) {
  data &= 0xFFFF;
  if (address >= REG_COL_ENABLE_0 && address <= REG_COL_ENABLE_3) model->epoch.enable_writes++;
  if (address == REG_PIX_READ || address == REG_CORE_READ) model->epoch.matrix_reads++;
  if (address >= 1 && address <= REG_INJECT_COL_MASK) {
    model->epoch.registers[address] = data;
  } else if (address == REG_PIX_ROW || address == REG_PIX_PAIR || address == REG_CORE_SELECT ||
             address == REG_MERGE_CONTROL || address == REG_DATA_PACE) {
    model->epoch.registers[address] = data;
  }
  if (address == REG_MERGE_CONTROL) {
    ND_PUSH(model->epoch.merge_writes, crossing);
    ND_PUSH(model->epoch.merge_writes, (long)(data & 0x01FF));
  }
  if (address == REG_DATA_PACE) {
    ND_PUSH(model->epoch.pace_writes, crossing);
    ND_PUSH(model->epoch.pace_writes, (long)(data & 0xF));
  }
  if (address == REG_RESYNC_BOUND) {
    if (data != 0xFFFF) {
      model->epoch.bound_off_from = LONG_MAX;
    } else if (model->epoch.bound_off_from == LONG_MAX) {
      model->epoch.bound_off_from = crossing;
    }
  }
  if (address == REG_OUTPUT_MODE || address == REG_STREAM_EVENTS) {
    ND_PUSH(model->epoch.mode_writes, crossing);
    ND_PUSH(model->epoch.mode_writes, (long)model->epoch.registers[REG_OUTPUT_MODE]);
    ND_PUSH(model->epoch.mode_writes, (long)model->epoch.registers[REG_STREAM_EVENTS]);
  }
  switch (address) {
    case REG_TRIG_LATENCY:
    case REG_TRIG_WINDOW: {
      nd_settle_t settle;
      memset(&settle, 0, sizeof(settle));
      settle.write = crossing;
      settle.latency = (int)(model->epoch.registers[REG_TRIG_LATENCY] & 0x3FF);
      /* The register keeps what was written, and the latency is clamped only when applied */
      if (settle.latency < LATENCY_MIN) settle.latency = LATENCY_MIN;
      if (settle.latency > LATENCY_MAX) settle.latency = LATENCY_MAX;
      settle.window = (int)(model->epoch.registers[REG_TRIG_WINDOW] & 3) + 1;
      ND_PUSH(model->epoch.settles, settle);
      break;
    }
    case REG_TRIG_CONTROL:
      ND_PUSH(model->epoch.self_mode_changes, crossing);
      ND_PUSH(model->epoch.self_mode_changes, (long)(data & 1));
      break;
    case REG_SERVICE_RATIO:
      ND_PUSH(model->epoch.ratio_writes, crossing);
      ND_PUSH(model->epoch.ratio_writes, (long)(data & 0xFF));
      break;
    case REG_INJECT_ROW_MASK:
      model->epoch.row_mask = data & 0xFF;
      break;
    case REG_INJECT_COL_MASK:
      model->epoch.col_mask = data & 0xFF;
      break;
    case REG_PIX_WRITE:
      pixel_write(crossing, data);
      break;
    case REG_PIX_READ: {
      int row = (int)(model->epoch.registers[REG_PIX_ROW] & 0x1FF);
      int pair = (int)(model->epoch.registers[REG_PIX_PAIR] & 0xFF);
      unsigned address20 = (unsigned)row << 8 | (unsigned)pair;
      if (row >= model->epoch.rows || 2 * pair >= model->epoch.cols ||
          !column_enabled_now(pair / 4)) {
        push_disabled_read(crossing, 1, address20);
      } else {
        int pixel = row * model->epoch.cols + 2 * pair;
        unsigned value =
            (unsigned)model->epoch.config[pixel] | (unsigned)model->epoch.config[pixel + 1] << 8;
        push_read(crossing, 1, address20, value, 0xFFFF);
      }
      break;
    }
    case REG_CORE_READ: {
      unsigned select = model->epoch.registers[REG_CORE_SELECT];
      int core_column = (int)(select & 0x3F), core_row = (int)((select >> 6) & 0x3F);
      unsigned address20 = (unsigned)core_column << 6 | (unsigned)core_row;
      unsigned counter = (data & 3) == 3 ? 2 : data & 3;

      /* Core counters are compared in the scoreboard once the slots are known */
      if (8 * core_column >= model->epoch.cols || 8 * core_row >= model->epoch.rows ||
          !column_enabled_now(core_column)) {
        push_disabled_read(crossing, 2 + counter, address20);
      } else {
        push_read(crossing, 2 + counter, address20, 0, 0);
      }
      break;
    }
    case REG_MON_CONTROL:
      if ((data & 1) && !model->epoch.monitor_cleared) model->epoch.monitor_clear = crossing;
      if (data & 1) model->epoch.monitor_cleared = 1;
      if (data & 1) ND_PUSH(model->epoch.monitor_clears, crossing);
      break;
    default:
      break;
  }
  if (address >= REG_COL_ENABLE_0 && address <= REG_COL_ENABLE_3) {
    for (int column = 0; column < CORE_COLUMNS; column++) {
      nd_column_change_t change = {crossing + WORD_DELAY, column, column_enabled_now(column)};
      ND_PUSH(model->epoch.column_changes, change);
    }
  }
}

static void execute_command(long crossing) {
  unsigned first = model->epoch.command_data[0];
  unsigned chip = (first >> 6) & 7;
  unsigned broadcast = (first >> 5) & 1;
  if (chip != model->epoch.chip_id && !broadcast) return;
  if (model->epoch.command_code == 5) {
    unsigned address = (first & 0x1F) << 2 | ((model->epoch.command_data[1] >> 7) & 3);
    unsigned data = (model->epoch.command_data[1] & 0x7F) << 9 | (model->epoch.command_data[2] & 0x1FF);
    register_write(crossing, address, data);
  } else if (model->epoch.command_code == 6) {
    unsigned address = (first & 0x1F) << 2 | ((model->epoch.command_data[1] >> 7) & 3);
    register_read(crossing, address);
  } else {
    unsigned delay = model->epoch.command_data[1] & 0x1FF;
    model->epoch.cal_pending = 1;
    model->epoch.cal_digital = (int)((first >> 4) & 1);
    model->epoch.cal_fire = crossing + (delay < 2 ? 2 : (long)delay);
  }
}

static void break_command(long crossing) {
  if (model->epoch.command_code >= 0) count_monitor(MON_BROKEN_COMMAND, crossing);
  model->epoch.command_code = -1;
}

/* Lock changes up to and including this crossing */
static void apply_lock(long upto) {
  while (model->lock_next < model->lock_changes.size && model->lock_changes.data[model->lock_next] <= upto) {
    long crossing = model->lock_changes.data[model->lock_next];
    int level = (int)model->lock_changes.data[model->lock_next + 1];
    if (model->lock_level && !level && crossing >= model->epoch.release) {
      count_monitor(MON_LOCK_LOSS, crossing);
      break_command(crossing);
      model->epoch.unaligned_from =
          model->lock_next / 2 < model->lock_actual.size ? model->lock_actual.data[model->lock_next / 2] : crossing;
    }
    model->lock_level = level;
    model->lock_next += 2;
  }
}

/* Instances */

static int chips_in_use(void) {
  int count = 0;
  for (int chip = 0; chip < ND_CHIPS; chip++) count += chips[chip].initialized;
  return count;
}

/* A bad index goes to chip 0, so that the report reaches a live instance */
static void select_chip(int chip) {
  if (chip < 0 || chip >= ND_CHIPS) {
    model = &chips[0];
    nd_error("chip index %d, where 0 to %d are defined", chip, ND_CHIPS - 1);
    return;
  }
  model = &chips[chip];
  model->index = chip;
  nd_options = &model->options;
  nd_scoreboard_select(model->stats);
  nd_error_chip(chips_in_use() > 1 ? chip : -1);
}

static void release_chip(nd_model_t *chip) {
  if (!chip->initialized) return;
  model = chip;
  free_epoch();
  nd_decoder_free(&chip->decoder);
  nd_scoreboard_delete(chip->stats);
  chip->stats = NULL;
  chip->initialized = 0;
}

/* Public interface */

/* Chip 0 starts a new run, so it also clears the errors and every other chip */
void nd_model_chip_init(int chip, int rows, int cols, unsigned chip_id) {
  if (chip == 0) {
    for (int other = 0; other < ND_CHIPS; other++) release_chip(&chips[other]);
    nd_error_clear();
  }
  select_chip(chip);
  release_chip(model);
  model->initialized = 1;
  model->stats = nd_scoreboard_new();
  select_chip(chip);
  memset(&model->options, 0, sizeof(model->options));
  for (int k = 0; k < ND_INPUTS; k++) {
    model->options.input_chip[k] = -1;
    model->input_lock[k] = 0;
  }
  nd_decoder_init(&model->decoder);
  free(model->disc_level);
  model->disc_level = calloc((size_t)rows * (size_t)cols, 1);
  model->lock_actual.size = 0;
  model->lock_changes.size = 0;
  model->lock_next = 0;
  model->lock_level = 1;
  model->late_strobes.size = 0;
  model->latest_crossing = 0;
  model->arrivals = 0;
  for (int lane = 0; lane < ND_LANES; lane++) {
    model->in_flight[lane].size = 0;
    model->in_flight_head[lane] = 0;
  }
  start_epoch(rows, cols, chip_id, 0, 0);
}

static void close_epoch(long crossing, int cut) {
  apply_lock(crossing);
  if (model->epoch.cal_pending && model->epoch.cal_fire <= crossing) fire_injection();
  model->epoch.end = crossing;
  nd_decoder_parse(&model->decoder, !cut);
  nd_scoreboard_epoch(&model->epoch, &model->decoder, cut);
}

void nd_model_chip_reset(int chip, long crossing) {
  select_chip(chip);
  seen_crossing(crossing);
  int rows = model->epoch.rows, cols = model->epoch.cols, index = model->epoch.index;
  unsigned chip_id = model->epoch.chip_id;
  if (!model->initialized) return;
  close_epoch(crossing, 1);
  nd_decoder_reset(&model->decoder);
  free_epoch();
  start_epoch(rows, cols, chip_id, index + 1, crossing);

  /* Pixels still high go on into the new epoch */
  for (int pixel = 0; model->disc_level && pixel < rows * cols; pixel++) {
    if (!model->disc_level[pixel]) continue;
    nd_pixel_event_t event = {crossing, pixel, 0, 1, 0};
    ND_PUSH(model->epoch.pixel_events, event);
  }
}

void nd_model_chip_reset_release(int chip, long crossing) {
  select_chip(chip);
  model->epoch.release = crossing;
}

void nd_model_chip_lock(int chip, long crossing, int lock) {
  nd_model_chip_lock_exact(chip, crossing, crossing, lock);
}

void nd_model_chip_lock_exact(int chip, long crossing, long effect, int lock) {
  select_chip(chip);
  seen_crossing(crossing);
  ND_PUSH(model->lock_changes, effect);
  ND_PUSH(model->lock_changes, (long)(lock != 0));
  ND_PUSH(model->lock_actual, crossing);
}

/* The testbench tells of a late strobe ahead of time, so its crossing does not count as seen */
void nd_model_chip_strobe_late(int chip, long crossing, int cycles) {
  select_chip(chip);
  if (cycles < 1 || cycles >= CROSSING_CYCLES) {
    nd_error("crossing %ld: strobe %d cycles late, where 1 to 11 are defined", crossing, cycles);
    return;
  }
  ND_PUSH(model->late_strobes, crossing);
  ND_PUSH(model->late_strobes, (long)cycles);
}

void nd_model_chip_symbol(int chip, long crossing, unsigned symbol) {
  select_chip(chip);
  seen_crossing(crossing);
  unsigned code = (symbol >> 13) & 7;
  unsigned data = (symbol >> 4) & 0x1FF;

  if (crossing < model->epoch.release) return;
  if (model->epoch.cal_pending && model->epoch.cal_fire <= crossing) fire_injection();

  /* The synchronizer shows the level of the crossing before the strobe */
  apply_lock(crossing - 1);
  if (!model->lock_level) return;
  model->epoch.symbols_taken++;
  if (model->epoch.aligned_from == LONG_MAX) model->epoch.aligned_from = crossing;
  if (model->epoch.unaligned_from >= 0) {
    ND_PUSH(model->epoch.unaligned, model->epoch.unaligned_from);
    ND_PUSH(model->epoch.unaligned, crossing);
    model->epoch.unaligned_from = -1;
  }

  if (nd_symbol_crc(symbol >> 4) != (symbol & 0xF)) {
    count_monitor(MON_BAD_CHECK, crossing);
    break_command(crossing);
    return;
  }

  switch (code) {
    case 0:
      if (model->epoch.command_code < 0) {
        count_monitor(MON_UNEXPECTED_DATA, crossing);
        break;
      }
      model->epoch.command_data[model->epoch.command_symbols++] = data;
      if (model->epoch.command_symbols == model->epoch.command_length) {
        execute_command(crossing);
        model->epoch.command_code = -1;
      }
      break;
    case 1:
      for (int bit = 3; bit >= 0; bit--) {
        nd_trigger_t trigger;
        if (!((data >> (5 + bit)) & 1)) continue;
        if (model->epoch.registers[REG_TRIG_CONTROL] & 1) {
          count_monitor(MON_IGNORED_TRIGGERS, crossing);
          continue;
        }
        memset(&trigger, 0, sizeof(trigger));
        trigger.arrival = crossing;
        trigger.crossing = crossing - 1 - bit;
        trigger.ext_tag = (data & 0x1F) << 2 | (unsigned)bit;
        trigger.bcr = model->epoch.bcr;
        trigger.item = -1;
        ND_PUSH(model->epoch.triggers, trigger);
      }
      break;
    case 2:
      model->epoch.bcr = crossing;
      ND_PUSH(model->epoch.bcrs, crossing);
      break;
    case 3:
      ND_PUSH(model->epoch.ecr, crossing);
      break;
    case 4:
      break;
    default:
      break_command(crossing);
      model->epoch.command_code = (int)code;
      model->epoch.command_data[0] = data;
      model->epoch.command_symbols = 1;
      model->epoch.command_length = code == 5 ? 3 : 2;
      break;
  }
}

void nd_model_chip_disc(int chip, long crossing, int pixel, int value) {
  nd_model_chip_disc_phase(chip, crossing, 0, pixel, value);
}

/* The crossing that a change is sampled in is worked out with the edges, once every late
   strobe is known */
void nd_model_chip_disc_phase(int chip, long crossing, int phase, int pixel, int value) {
  select_chip(chip);
  nd_pixel_event_t event = {crossing, pixel, 0, value != 0, phase};
  seen_crossing(crossing);
  if (pixel < 0 || pixel >= model->epoch.rows * model->epoch.cols) {
    nd_error("disc change for pixel %d outside the %d x %d matrix", pixel, model->epoch.rows, model->epoch.cols);
    return;
  }
  if (phase < 0 || phase >= 2 * CROSSING_CYCLES) {
    nd_error("crossing %ld: disc change of pixel %d at phase %d", crossing, pixel, phase);
    return;
  }
  ND_PUSH(model->epoch.pixel_events, event);
  model->disc_level[pixel] = (unsigned char)(value != 0);
}

void nd_model_chip_inject_seen(int chip, long crossing, int pixel) {
  select_chip(chip);
  seen_crossing(crossing);
  nd_injection_t injection = {crossing, pixel, 0, -1, -1, -1};
  ND_PUSH(model->epoch.injections_seen, injection);
}

void nd_model_chip_inject_level(int chip, long crossing, int phase, int pixel, int level) {
  select_chip(chip);
  seen_crossing(crossing);
  if (level) {
    nd_injection_t injection = {crossing, pixel, 0, -1, phase, -1};
    ND_PUSH(model->epoch.injections_seen, injection);
    return;
  }
  for (long i = model->epoch.injections_seen.size - 1; i >= 0; i--) {
    nd_injection_t *injection = &model->epoch.injections_seen.data[i];
    if (injection->pixel != pixel) continue;
    if (injection->rise_phase < 0 || injection->fall_phase >= 0) break;
    injection->fall_crossing = crossing;
    injection->fall_phase = phase;
    return;
  }
  nd_error("crossing %ld: inject_o of pixel %d fell without a rise", crossing, pixel);
}

void nd_model_chip_frame(int chip, int lane, unsigned sync, unsigned long long payload, long crossing) {
  select_chip(chip);
  seen_crossing(crossing);
  nd_decoder_frame(&model->decoder, lane, sync, payload, crossing);
  if (model->options.lane_arrivals && lane >= 0 && lane < ND_LANES) {
    ND_PUSH(model->in_flight[lane], (unsigned long long)sync);
    ND_PUSH(model->in_flight[lane], payload);
  }
}

/*
 * A frame of a lane as it reaches the receiver, after a link delay of its own. The streams are
 * followed on each lane on its own, so only each lane's order matters, and it must be the order
 * of the takes: every arrival must be the lane's oldest frame taken and not yet arrived.
 */
void nd_model_chip_lane_arrival(int chip, int lane, unsigned sync, unsigned long long payload,
                                long crossing) {
  long head;
  select_chip(chip);
  seen_crossing(crossing);
  nd_check();
  if (!model->options.lane_arrivals || lane < 0 || lane >= ND_LANES) {
    nd_error("lane %d crossing %ld: arrival reported without the lane_arrivals option or on no "
             "lane",
             lane, crossing);
    return;
  }
  head = model->in_flight_head[lane];
  if (head >= model->in_flight[lane].size) {
    nd_error("lane %d crossing %ld: frame arrives that the lane has not sent", lane, crossing);
    return;
  }
  if (model->in_flight[lane].data[head] != sync || model->in_flight[lane].data[head + 1] != payload) {
    nd_error("lane %d crossing %ld: arriving frame %u 0x%016llx, where the lane's next frame "
             "taken was %llu 0x%016llx",
             lane, crossing, sync, payload, model->in_flight[lane].data[head],
             model->in_flight[lane].data[head + 1]);
  }
  model->in_flight_head[lane] = head + 2;
  model->arrivals++;

  /* Arrived frames are dropped now and then, so the list holds only those in flight */
  if (model->in_flight_head[lane] >= 4096) {
    long left = model->in_flight[lane].size - model->in_flight_head[lane];
    memmove(model->in_flight[lane].data, model->in_flight[lane].data + model->in_flight_head[lane],
            (size_t)left * sizeof(unsigned long long));
    model->in_flight[lane].size = left;
    model->in_flight_head[lane] = 0;
  }
}

void nd_model_chip_input_frame(int chip, int input, unsigned sync, unsigned long long payload,
                               long crossing) {
  nd_input_frame_t frame;
  select_chip(chip);
  seen_crossing(crossing);
  if (input < 0 || input >= ND_INPUTS) {
    nd_error("frame on input %d, which does not exist", input);
    return;
  }
  frame.crossing = crossing;
  frame.sync = sync & 3;
  frame.plain = nd_descramble(&model->input_scrambler[input], payload);
  ND_PUSH(model->epoch.inputs[input], frame);
}

void nd_model_chip_input_lock(int chip, int input, long crossing, int lock) {
  select_chip(chip);
  seen_crossing(crossing);
  if (input < 0 || input >= ND_INPUTS) {
    nd_error("lock of input %d, which does not exist", input);
    return;
  }
  model->input_lock[input] = lock != 0;
  ND_PUSH(model->epoch.input_locks[input], crossing);
  ND_PUSH(model->epoch.input_locks[input], (long)(lock != 0));
}

/*
 * Link check: the data payloads that an input received must be consecutive data payloads of
 * the lane 0 of the chip that feeds it. Both lists hold only the last reset period, so the
 * check is made only where neither chip was reset.
 */
static void check_links(void) {
  for (int chip = 0; chip < ND_CHIPS; chip++) {
    const nd_model_t *primary = &chips[chip];
    if (!primary->initialized) continue;
    for (int input = 0; input < ND_INPUTS; input++) {
      int source = primary->options.input_chip[input];
      const nd_model_t *secondary;
      long start = -1, next = 0, matched = 0;
      if (source < 0) continue;
      select_chip(chip);
      if (source >= ND_CHIPS || !chips[source].initialized || source == chip) {
        nd_error("input %d is fed by chip %d, which is not another initialized chip", input,
                 source);
        continue;
      }
      secondary = &chips[source];
      if (primary->epoch.index != 0 || secondary->epoch.index != 0) {
        nd_note("input %d: link from chip %d not compared, since a chip was reset", input, source);
        continue;
      }
      for (long f = 0; f < primary->epoch.inputs[input].size; f++) {
        const nd_input_frame_t *frame = &primary->epoch.inputs[input].data[f];
        const nd_lane_word_t *words = secondary->decoder.words[0].data;
        long size = secondary->decoder.words[0].size;
        if (frame->sync != ND_SYNC_DATA) continue;
        /* The first frame may meet a descrambler that is not yet in step */
        if (start < 0) {
          for (start = 0; start < size && words[start].payload != frame->plain; start++) {
          }
          next = start;
          if (start == size && f == 0) {
            start = -1;
            continue;
          }
        }
        nd_check();
        if (start == size) {
          nd_error("input %d crossing %ld: first data payload 0x%016llx is none that chip %d's "
                   "lane 0 sent",
                   input, frame->crossing, frame->plain, source);
          break;
        }
        if (next >= size || words[next].payload != frame->plain) {
          nd_error("input %d crossing %ld: data payload 0x%016llx, where chip %d's lane 0 sent "
                   "0x%016llx as payload %ld",
                   input, frame->crossing, frame->plain, source,
                   next < size ? words[next].payload : 0ULL, next);
          break;
        }
        next++;
        matched++;
      }
      nd_note("input %d: %ld data payloads compared with chip %d's lane 0", input, matched,
              source);
    }
  }
}

/* Every chip's last epoch, then the checks across chips */
int nd_model_finish_all(void) {
  int any = 0;
  for (int chip = 0; chip < ND_CHIPS; chip++) {
    if (!chips[chip].initialized) continue;
    any = 1;
    select_chip(chip);
    close_epoch(model->latest_crossing + 1, 0);
    nd_scoreboard_final();
  }
  if (!any) {
    printf("nd_model: finish without init\n");
    return 1;
  }
  check_links();
  nd_error_chip(-1);
  printf("nd_model: %ld checks, %ld errors\n", nd_check_count(), nd_error_count());
  return (int)nd_error_count();
}

int nd_model_finish(void) { return nd_model_finish_all(); }

long nd_model_checks(void) { return nd_check_count(); }

void nd_model_chip_stats(int chip, FILE *out) {
  select_chip(chip);
  nd_scoreboard_stats(out);
}

void nd_model_chip_report(int chip) { nd_model_chip_stats(chip, stdout); }

void nd_model_stats(FILE *out) { nd_model_chip_stats(0, out); }

void nd_model_report(void) { nd_model_chip_stats(0, stdout); }

void nd_model_chip_trim(int chip, long crossing, int pixel, unsigned value) {
  select_chip(chip);
  unsigned expected, before;
  long written;
  seen_crossing(crossing);
  if (crossing < model->epoch.release) return;
  if (pixel < 0 || pixel >= model->epoch.rows * model->epoch.cols) {
    nd_error("trim_o of pixel %d outside the %d x %d matrix", pixel, model->epoch.rows, model->epoch.cols);
    return;
  }
  expected = model->epoch.config[pixel] & 0xFu;
  before = model->epoch.config_before[pixel] & 0xFu;
  written = model->epoch.config_written[pixel];
  nd_check();

  /* trim_o follows a write from the end of the crossing of its word */
  if (written != LONG_MIN && crossing < written) expected = before;
  if (value == expected) return;
  nd_error("crossing %ld: trim_o of pixel %d (row %d col %d) is %u, expected %u", crossing, pixel,
           pixel / model->epoch.cols, pixel % model->epoch.cols, value, expected);
}


void nd_model_chip_option(int chip, const char *name, long value) {
  select_chip(chip);
  int counter;
  if (strcmp(name, "no_timeouts") == 0) {
    model->options.no_timeouts = value != 0;
  } else if (strcmp(name, "status_held_floor") == 0) {
    model->options.status_held_floor = value;
  } else if (strcmp(name, "overtake_floor") == 0) {
    model->options.overtake_floor = value;
  } else if (strcmp(name, "exact_counters") == 0) {
    model->options.exact_counters = value != 0;
  } else if (strcmp(name, "drop_balance") == 0) {
    model->options.drop_balance = value != 0;
  } else if (strcmp(name, "settled_drops") == 0) {
    model->options.settled_drops = value != 0;
  } else if (strcmp(name, "free_service_positions") == 0) {
    model->options.free_service_positions = value != 0;
  } else if (sscanf(name, "counter_floor_%d", &counter) == 1 && counter >= 0 &&
             counter < ND_MONITORS_ALL) {
    model->options.counter_floor[counter] = value;
  } else if (strcmp(name, "forward_all") == 0) {
    model->options.forward_all = value != 0;
  } else if (strcmp(name, "lane_arrivals") == 0) {
    model->options.lane_arrivals = value != 0;
  } else if (sscanf(name, "input_chip_%d", &counter) == 1 && counter >= 0 &&
             counter < ND_INPUTS) {
    model->options.input_chip[counter] = (int)value;
  } else {
    nd_error("unknown model option '%s'", name);
  }
}

void nd_model_chip_upset(int chip, long crossing, int column) {
  select_chip(chip);
  seen_crossing(crossing);
  ND_PUSH(model->epoch.upsets, crossing);
  ND_PUSH(model->epoch.upsets, (long)column);
}

long nd_model_chip_disabled_reads(int chip) {
  select_chip(chip);
  return model->epoch.disabled_reads;
}

long nd_model_chip_matrix_reads(int chip) {
  select_chip(chip);
  return model->epoch.matrix_reads;
}

long nd_model_chip_enable_writes(int chip) {
  select_chip(chip);
  return model->epoch.enable_writes;
}

void nd_model_chip_register_upset(int chip, long crossing) {
  select_chip(chip);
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
  for (long i = 0; i + 1 < model->late_strobes.size; i += 2) {
    if (model->late_strobes.data[i] <= crossing) cycle += model->late_strobes.data[i + 1];
  }
  return cycle;
}

/* The cycle that ends at the crossing edge, the last of the crossing's fine window. The edges
   of a late strobe's crossing s, and of s+1 from 4 cycles late on, left with strobes of the
   old grid, so they keep its place. */
static long edge_cycle(long crossing) {
  long cycle = crossing_start(crossing) + SAMPLE_PHASE;
  for (long i = 0; i + 1 < model->late_strobes.size; i += 2) {
    long late = model->late_strobes.data[i], cycles = model->late_strobes.data[i + 1];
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

long nd_model_edge_cycle(long crossing) { return edge_cycle(crossing); }

long nd_model_crossing_start(long crossing) { return crossing_start(crossing); }

/* The crossing of the testbench that holds a cycle */
long nd_model_crossing_of_cycle(long cycle) {
  long crossing = cycle / CROSSING_CYCLES;
  while (crossing_start(crossing) > cycle) crossing--;
  while (crossing_start(crossing + 1) <= cycle) crossing++;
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
  model->hitor_intervals.size = 0;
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
          ND_PUSH(model->hitor_intervals, high_from);
          ND_PUSH(model->hitor_intervals, crossing);
        }
      }
      level = next;
    }
    if (level) {
      add_edge(state, pixel, high_from, state->end, 1, high_fine);
      if ((hitor_config >> 6) & 1 && column_enabled_at(state, pixel % state->cols / 8, high_from)) {
        ND_PUSH(model->hitor_intervals, high_from);
        ND_PUSH(model->hitor_intervals, state->end);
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

/* Latency and window of the last write before a crossing. The apply bounds of the
   settles are not known yet when the self triggers are made, and a self trigger that
   arrives between a write and the end of its settling is rejected, so an accepted one
   always runs with the values of the last write before it. */
static void written_params_before(const nd_epoch_t *state, long crossing, int *latency,
                                  int *window) {
  *latency = 500;
  *window = 1;
  for (long i = 0; i < state->settles.size; i++) {
    if (state->settles.data[i].write >= crossing) break;
    *latency = state->settles.data[i].latency;
    *window = state->settles.data[i].window;
  }
}

/* The BCR in force when a self trigger is made, which also counts one in its own crossing */
static long self_trigger_bcr(const nd_epoch_t *state, long arrival, int early) {
  long bcr = LONG_MIN;
  for (long i = 0; i < state->bcrs.size; i++) {
    long crossing = state->bcrs.data[i];
    if (crossing < arrival || (crossing == arrival && !early)) bcr = crossing;
  }
  return bcr;
}

/* External triggers stay ignored after self-trigger mode is switched off in crossing s, until
   the last self trigger made by then has closed. Triggers of symbols with their strobe up to
   t + W - 3 + D_DEC of that trigger are dropped here, counted in IGNORED_TRIGGERS, and added
   to every exact read of that counter made after them. */
static void drain_switch_offs(nd_epoch_t *state) {
  const unsigned ignored_address = REG_MONITOR_BASE + 2 * MON_IGNORED_TRIGGERS;
  int mode = 0;
  for (long c = 0; c + 1 < state->self_mode_changes.size; c += 2) {
    long off = state->self_mode_changes.data[c];
    int next = (int)state->self_mode_changes.data[c + 1];
    long last = -1, bound = LONG_MIN, kept = 0;
    int was_on = mode;
    mode = next;
    if (!was_on || next) continue;

    for (long i = 0; i < state->triggers.size; i++) {
      const nd_trigger_t *trigger = &state->triggers.data[i];
      if (!trigger->self || trigger->arrival > off) continue;
      if (last < 0 || trigger->crossing > state->triggers.data[last].crossing) last = i;
    }
    if (last < 0) continue;
    bound = state->triggers.data[last].crossing + state->triggers.data[last].window - 3 +
            DECIDE_DELAY;
    ND_PUSH(state->drain_bounds, state->triggers.data[last].crossing);

    for (long i = 0; i < state->triggers.size; i++) {
      nd_trigger_t trigger = state->triggers.data[i];
      if (trigger.self || trigger.arrival <= off || trigger.arrival > bound) {
        state->triggers.data[kept++] = trigger;
        continue;
      }
      ND_PUSH(state->counted[MON_IGNORED_TRIGGERS], trigger.arrival);
      for (long k = 0; k < state->reads.size; k++) {
        nd_readback_t *read = &state->reads.data[k];
        if (read->source != 0 || read->address != ignored_address || read->mask != 0xFFFF)
          continue;
        if (trigger.arrival < read->crossing) read->data = (read->data + 1) & 0xFFFF;
      }
    }
    state->triggers.size = kept;
  }
}

/* Self triggers from rising edges of the global hit-OR, then L1IDs in table order */
void nd_model_self_triggers(nd_epoch_t *state) {
  long pairs = model->hitor_intervals.size / 2;
  long merged_end = LONG_MIN;
  unsigned self_count = 0;
  long ecr_index = 0;
  unsigned l1id = 0;
  if (pairs > 1) qsort(model->hitor_intervals.data, (size_t)pairs, 2 * sizeof(long), compare_interval);
  for (long i = 0; i < pairs; i++) {
    long start = model->hitor_intervals.data[2 * i], stop = model->hitor_intervals.data[2 * i + 1];
    if (start > merged_end) {
      int latency, window;
      if (self_mode_at(state, start + HIT_OR_DELAY)) {
        long reach = edge_cycle(start) + HIT_OR_CYCLES;
        nd_trigger_t trigger;
        memset(&trigger, 0, sizeof(trigger));
        written_params_before(state, start + HIT_OR_DELAY, &latency, &window);
        trigger.arrival = nd_model_crossing_of_cycle(reach);
        trigger.crossing = start + latency + window - 1;
        trigger.window = window;
        trigger.self = 1;
        trigger.early = reach == crossing_start(trigger.arrival);
        trigger.ext_tag = self_count & 0x7F;
        trigger.item = -1;
        trigger.bcr = self_trigger_bcr(state, trigger.arrival, trigger.early);
        ND_PUSH(state->triggers, trigger);
        self_count++;
      }
    }
    if (stop > merged_end) merged_end = stop;
  }
  drain_switch_offs(state);
  if (state->triggers.size > 1)
    qsort(state->triggers.data, (size_t)state->triggers.size, sizeof(nd_trigger_t), compare_arrival);

  /* L1ID counts in table order, and an ECR restarts it for the triggers after it. A self
     trigger is made in phases 2 to 4 of its arrival crossing, so an ECR whose strobe opens
     that crossing comes first, unless the hit-OR came in phase 0. An external trigger never
     shares its crossing with an ECR. */
  for (long i = 0; i < state->triggers.size; i++) {
    nd_trigger_t *trigger = &state->triggers.data[i];
    int restart = 0;
    while (ecr_index < state->ecr.size &&
           (state->ecr.data[ecr_index] < trigger->arrival ||
            (state->ecr.data[ecr_index] == trigger->arrival && !trigger->early))) {
      ecr_index++;
      restart = 1;
    }
    if (restart) l1id = 0;
    trigger->l1id = l1id & 0xFF;
    l1id++;
    if (trigger->self)
      written_params_before(state, trigger->arrival, &trigger->latency, &trigger->window);
    else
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

/* Hits of one pixel in an event, and how many of them carry a given ToT; two slots of a region
   can send the same pixel twice */
static int event_pixel_hits(const nd_item_t *item, int row, int col, int tot, int *with_tot) {
  long low = 0, high = item->hits.size;
  int hits = 0;
  *with_tot = 0;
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
       low++) {
    hits++;
    if (item->hits.data[low].tot == tot) (*with_tot)++;
  }
  return hits;
}

/* Leading edges of one pixel within a trigger window, found around an edge of its region, with
   those of the same ToT and whether any of them is uncertain */
static int window_pixel_edges(const nd_epoch_t *state, long index, const nd_trigger_t *trigger,
                              int *same_tot, int *uncertain) {
  const nd_edge_t *edge = &state->edges.data[index];
  int edges = 0;
  *same_tot = 0;
  *uncertain = 0;
  for (long k = index; k >= 0; k--) {
    const nd_edge_t *other = &state->edges.data[k];
    if (other->region != edge->region || other->crossing < trigger->window_low) break;
    if (other->pixel != edge->pixel || other->crossing > trigger->window_high) continue;
    edges++;
    if (other->tot == edge->tot) (*same_tot)++;
    if (other->uncertain) *uncertain = 1;
  }
  for (long k = index + 1; k < state->edges.size; k++) {
    const nd_edge_t *other = &state->edges.data[k];
    if (other->region != edge->region || other->crossing > trigger->window_high) break;
    if (other->pixel != edge->pixel || other->crossing < trigger->window_low) continue;
    edges++;
    if (other->tot == edge->tot) (*same_tot)++;
    if (other->uncertain) *uncertain = 1;
  }
  return edges;
}

enum { EDGE_ABSENT, EDGE_SEEN, EDGE_EITHER };

/* Whether an event carries the hit of one leading edge. A pixel with more edges in the window
   than hits in the event shows which of them it kept only through the ToT, and only where no
   other edge of it in the window has the same ToT. */
static int edge_in_event(const nd_epoch_t *state, long index, const nd_trigger_t *trigger,
                         const nd_item_t *item) {
  const nd_edge_t *edge = &state->edges.data[index];
  int with_tot, same_tot, uncertain;
  int hits = event_pixel_hits(item, edge->pixel / state->cols, edge->pixel % state->cols,
                              edge->tot, &with_tot);
  int edges;
  if (hits == 0) return EDGE_ABSENT;
  edges = window_pixel_edges(state, index, trigger, &same_tot, &uncertain);
  if (hits >= edges) return EDGE_SEEN;
  if (item->mode.tot_off || uncertain) return EDGE_EITHER;
  if (with_tot == 0) return EDGE_ABSENT;
  if (with_tot >= same_tot) return EDGE_SEEN;
  return EDGE_EITHER;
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

/* Ties of groups of one pixel. An event that holds fewer hits of a pixel than the pixel has
   edges in its window, where no ToT tells them apart, shows how many of the undecided groups of
   those edges were stored, though not which. Only groups with no other pixel are tied, and each
   to one event at most. */
static void tie_groups(nd_epoch_t *state, const nd_decoder_t *source) {
  long *group_of_edge = malloc((size_t)(state->edges.size + 1) * sizeof(long));
  for (long g = 0; g < state->groups.size; g++) {
    const nd_group_t *group = &state->groups.data[g];
    for (int e = 0; e < group->edge_count; e++) group_of_edge[group->first_edge + e] = g;
  }

  for (long g = 0; g < state->groups.size; g++) {
    const nd_group_t *group = &state->groups.data[g];
    const nd_edge_t *edge = &state->edges.data[group->first_edge];
    int column = (edge->pixel % state->cols) / 8;
    if (group->status != ND_GROUP_UNKNOWN || group->edge_count != 1 || group->tie >= 0) continue;
    for (int s = 0; s < group->select_count && state->groups.data[g].tie < 0; s++) {
      const nd_trigger_t *trigger = &state->triggers.data[state->selects.data[group->first_select + s]];
      const nd_item_t *item = &source->items.data[trigger->item];
      long members[8];
      int count = 0, stored = 0, usable = 1, with_tot, hits;
      long first = group->first_edge;
      if (state->select_seen.data[group->first_select + s] != 2 || event_has_timeout(item, column))
        continue;
      hits = event_pixel_hits(item, edge->pixel / state->cols, edge->pixel % state->cols, edge->tot,
                              &with_tot);

      /* Edges of the pixel in the window */
      while (first > 0 && state->edges.data[first - 1].region == edge->region &&
             state->edges.data[first - 1].crossing >= trigger->window_low)
        first--;
      for (long k = first; k < state->edges.size && usable; k++) {
        const nd_edge_t *other = &state->edges.data[k];
        const nd_group_t *owner = &state->groups.data[group_of_edge[k]];
        if (other->region != edge->region || other->crossing > trigger->window_high) break;
        if (other->pixel != edge->pixel || other->crossing < trigger->window_low) continue;
        if (other->uncertain) usable = 0;
        if (owner->status == ND_GROUP_STORED) {
          stored++;
        } else if (owner->status == ND_GROUP_UNKNOWN) {
          if (owner->edge_count != 1 || owner->tie >= 0 || count == 8) usable = 0;
          if (usable) members[count++] = group_of_edge[k];
        }
      }
      if (!usable || count == 0 || hits < stored || hits - stored > count) continue;

      /* Members are in crossing order, so the first one leads */
      for (int m = 0; m < count; m++) {
        nd_group_t *member = &state->groups.data[members[m]];
        member->tie = members[0];
      }
      state->groups.data[members[0]].tie_size = count;
      state->groups.data[members[0]].tie_stored = hits - stored;
      state->groups.data[members[0]].tie_last = state->groups.data[members[count - 1]].crossing;
    }
  }
  free(group_of_edge);
}

void nd_model_groups(nd_epoch_t *state, nd_decoder_t *source) {
  window_t *windows;
  long window_count = 0;
  long occupants_size = 0;
  unsigned long long timeout_columns = 0;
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
    if (trigger->item >= 0) {
      const nd_item_t *item = &source->items.data[trigger->item];
      for (long t = 0; t < item->timeouts.size; t++) timeout_columns |= 1ULL << item->timeouts.data[t];
    }
    windows[window_count].window_low = trigger->window_low;
    windows[window_count].trigger = j;
    window_count++;
  }
  if (window_count > 1) qsort(windows, (size_t)window_count, sizeof(window_t), compare_window);

  for (long i = 0; i < state->edges.size;) {
    nd_group_t group;
    long low = 0, high = window_count;
    long readout = LONG_MIN, disabled = LONG_MIN, close = LONG_MIN;
    int min_count = 0, max_count = 0, present = 0, absent = 0;
    int latency, window, uncertain, d_min, d_max, column;
    memset(&group, 0, sizeof(group));
    group.tie = -1;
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
      if (trigger->crossing + trigger->window - 1 + DECIDE_DELAY > close)
        close = trigger->crossing + trigger->window - 1 + DECIDE_DELAY;
      if (event_has_timeout(item, column)) {
        long release = timed_out_release(state, source, windows[w].trigger, column);
        if (release > readout) readout = release;
      }
      {
        long disable = disabled_during(state, trigger, item, column);
        if (disable > disabled) disabled = disable;
      }

      for (int e = 0; e < group.edge_count; e++) {
        int outcome = edge_in_event(state, group.first_edge + e, trigger, item);
        if (outcome == EDGE_SEEN) seen = 1;
        if (outcome == EDGE_EITHER) ambiguous = 1;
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

    /* A selected slot is read out only after the tag of its last trigger closes, unless a
       resync or a disable of its column drops it first */
    if (close > group.min_end && !((timeout_columns >> column) & 1) &&
        nd_model_column_change_after(state, column, LONG_MIN, NULL) == LONG_MAX)
      group.min_end = close;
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
  tie_groups(state, source);
}

/* Chip 0, for the single-chip testbench */

void nd_model_init(int rows, int cols, unsigned chip_id) { nd_model_chip_init(0, rows, cols, chip_id); }
void nd_model_reset(long crossing) { nd_model_chip_reset(0, crossing); }
void nd_model_reset_release(long crossing) { nd_model_chip_reset_release(0, crossing); }
void nd_model_lock(long crossing, int lock) { nd_model_chip_lock(0, crossing, lock); }
void nd_model_lock_exact(long crossing, long effect, int lock) { nd_model_chip_lock_exact(0, crossing, effect, lock); }
void nd_model_strobe_late(long crossing, int cycles) { nd_model_chip_strobe_late(0, crossing, cycles); }
void nd_model_symbol(long crossing, unsigned symbol) { nd_model_chip_symbol(0, crossing, symbol); }
void nd_model_disc(long crossing, int pixel, int value) { nd_model_chip_disc(0, crossing, pixel, value); }
void nd_model_disc_phase(long crossing, int phase, int pixel, int value) { nd_model_chip_disc_phase(0, crossing, phase, pixel, value); }
void nd_model_inject_seen(long crossing, int pixel) { nd_model_chip_inject_seen(0, crossing, pixel); }
void nd_model_inject_level(long crossing, int phase, int pixel, int level) {
  nd_model_chip_inject_level(0, crossing, phase, pixel, level);
}
void nd_model_frame(int lane, unsigned sync, unsigned long long payload, long crossing) { nd_model_chip_frame(0, lane, sync, payload, crossing); }
void nd_model_trim(long crossing, int pixel, unsigned value) { nd_model_chip_trim(0, crossing, pixel, value); }
void nd_model_option(const char *name, long value) { nd_model_chip_option(0, name, value); }
void nd_model_upset(long crossing, int column) { nd_model_chip_upset(0, crossing, column); }
void nd_model_register_upset(long crossing) { nd_model_chip_register_upset(0, crossing); }
long nd_model_disabled_reads(void) { return nd_model_chip_disabled_reads(0); }
long nd_model_matrix_reads(void) { return nd_model_chip_matrix_reads(0); }
long nd_model_enable_writes(void) { return nd_model_chip_enable_writes(0); }
