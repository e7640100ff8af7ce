/*
 * Stimulus generator of the chip testbench.
 *
 * A scenario is a text file of "key = value" lines. A '#' starts a comment.
 * Keys marked (list) may be given many times. Crossings in timed lines count
 * from the start of traffic, which follows the configuration writes and, when
 * TRIG_LATENCY or TRIG_WINDOW is written, the settling time (1,024 crossings
 * plus a margin).
 *
 *   rows, cols            matrix size, must match the build
 *   chip_id               chip_id_i (default 3)
 *   seed                  generator seed, added to the run seed (default 1)
 *   crossings             length of the hit traffic (default 2000)
 *
 * Configuration, written at the start and again after a reset when given:
 *   latency, window       TRIG_LATENCY, TRIG_WINDOW (window 1 to 4)
 *   self_trigger          TRIG_CONTROL
 *   lanes, raw, tot, prefix, bcid, l1id, fine_time, source_field
 *                         OUTPUT_MODE fields (lanes 1, 2 or 4; tot 1 is on)
 *   merge_control, data_pace
 *                         MERGE_CONTROL and DATA_PACE
 *   stream_events, service_ratio, build_timeout, resync_bound
 *   col_enable            column enable mask, hexadecimal, column 0 at bit 0
 *   cal_width, cal_step, cal_fine_phase, inject_row_mask, inject_col_mask
 *                         cal_fine_phase is CAL_CONTROL[8:5], the window cycle in
 *                         which a digital injection rises
 *   pixel_all = BYTE      configuration byte of every pixel (bit 7 is fine_enable)
 *   pixel = ROW COL BYTE  configuration byte of one pixel (list)
 *   fine_fraction         share of pixels, drawn at random, whose byte also gets
 *                         fine_enable (default 0)
 *
 * Hits:
 *   hit_rate              pixel hits per cm2 and second, in GHz (default 0)
 *   cluster               square, random or line (default random)
 *   line_direction        both, vertical (along a column) or horizontal
 *   cluster_size          mean pixels per cluster (default 4)
 *   tot_max               largest random ToT (default 15)
 *   long_fraction         share of random hits longer than 15 (default 0.05)
 *   random_phase          1: every random hit rises and falls at a random phase of
 *                         its crossings, the pixels of a cluster within three cycles
 *   hit = X ROW COL TOT [PHASE]
 *                         one hit, TOT in crossings, may exceed 15 (list). It rises
 *                         at phase PHASE (0 to 11, default 0, r: drawn at random) of
 *                         crossing X and falls at the same phase TOT crossings later,
 *                         so a phase of 9 or more moves its leading edge to crossing X+1
 *   hit_all = X TOT [PHASE]
 *                         every pixel fires in crossing X (list)
 *   hit_box = X ROW COL HEIGHT WIDTH TOT [PHASE]
 *                         every pixel of a rectangle fires in crossing X (list)
 *   pulse = X PHASE ROW COL CYCLES
 *                         one pulse high from phase PHASE of crossing X for CYCLES
 *                         cycles, counted on the 12-cycle grid (list). It gives a
 *                         hit only when a crossing sample (phase 8) sees it
 *   inject_tot            ToT of the answer to an analog injection (default 5)
 *
 * Triggers:
 *   trigger_mode          none, periodic, poisson, burst or pattern
 *   trigger_period        crossings between periodic triggers (default 40)
 *   trigger_rate          Poisson rate in MHz (default 1)
 *   burst_size, burst_gap triggers in a burst, crossings from burst to burst
 *   trigger_pattern       4-bit patterns in hexadecimal, used in turn (list)
 *   trigger_every         symbols from pattern to pattern (default 1)
 *   trigger_start         first trigger crossing (default latency + window)
 *   trigger_end           end of triggers (default crossings + latency + window)
 *   trigger = X           one trigger for crossing X (list)
 *   trigger_limit         Poisson triggers drawn until this many, and the hit
 *                         traffic ends just after the last (default 0, no limit)
 *
 * Commands, each sent in the first free symbol from crossing X (list):
 *   write = X ADDR VALUE [CHIP|b]     register write, b for broadcast
 *   read = X ADDR [CHIP|b]            register read
 *   read_after = X ADDR [CHIP|b]      register read X crossings after the hit
 *                                     traffic ends
 *   cal = X DELAY analog|digital [CHIP|b]
 *   bcr = X, ecr = X                  counter resets
 *   symbol = X CODE DATA              any symbol with a good check field
 *   bad_symbol = X CODE DATA          the same with a bad check field
 *   read_counters = X                 read every monitor counter
 *   read_registers = X                read registers 0x00 to 0x17
 *   read_cores = X [SPACING]          read the stored, lost and dropped counters of every core,
 *                                     the next core SPACING crossings after the last.
 *                                     SERVICE_RATIO is set to 4 first, so that the
 *                                     readback queue keeps up under lane stalls
 *   matrix_reads = X COUNT            COUNT reads, each a write, of the core that CORE_SELECT
 *                                     and the pair that PIX_ROW and PIX_PAIR address: the
 *                                     stored, lost and dropped counters in turn, with a pixel
 *                                     read after every second one
 *
 * Output modes and trigger parameters at random, one write set every PERIOD
 * crossings from X to Y, drawn from the generator:
 *   mode_sweep = X Y PERIOD           OUTPUT_MODE and STREAM_EVENTS
 *   sweep_fine_time = 1               the mode sweep draws fine_time too
 *   latency_sweep = X Y PERIOD        TRIG_LATENCY (16 to 1,000) and TRIG_WINDOW
 *
 * Line and reset:
 *   lock = X 0|1          deserializer lock (list)
 *   reset = X             rst_ni pulse before crossing X (list)
 *   pace                  cycles per frame taken on a lane (default 24.75)
 *   jitter                spread of the pace, fraction (default 0.25)
 *   stall                 chance per cycle and lane of a stall, per mille
 *   stall_max             longest stall in cycles (default 64)
 *   hold = X Y [LANES]    no frame is taken in crossings X to Y-1 on the lanes of the
 *                         hexadecimal mask LANES, lane 0 at bit 0 (default F, every lane)
 *                         (list)
 *
 * Resets and lock drops at a cycle offset, with hits and triggers running through
 * them. FALL and RISE count cycles from the strobe of the symbol period that
 * holds crossing X, and the first symbol the chip takes afterwards is fixed:
 *   reset_phase = X FALL RISE
 *                         rst_ni pulse (list). The first symbol taken reads
 *                         TRIG_LATENCY. Then 16 probe hits follow, one a crossing
 *                         from 8 crossings after it, each alone in the window of
 *                         a trigger at the reset latency of 500
 *   reset_sweep = X SPACING COUNT FIRST
 *                         COUNT reset_phase pulses SPACING crossings apart, the
 *                         i-th rising at cycle 96 + (FIRST + i) mod 48 and falling
 *                         at cycle (7 + 13 i) mod 48
 *   lock_phase = X FALL RISE [LATE [bcr|ecr]]
 *                         cmd_lock_i drop (list). The first symbol taken after it
 *                         triggers the four crossings before it, and each of their
 *                         windows holds one probe hit, or it is a BCR or ECR when
 *                         one is named. Its strobe comes LATE cycles
 *                         (0 to 11) after the grid of the strobes before, because
 *                         the crossing before it is that much longer. A late strobe
 *                         adds probe hits in the crossings from one before it to
 *                         three after it, each triggered alone
 *   probe_phases          1: the probe hits of reset_phase and lock_phase rise at
 *                         phases 0 to 11 in turn, and a late strobe adds probes that
 *                         rise in the long crossing after its phase 11
 *   quiet                 cycles without data frames that end the drain
 *   max_cycles            watchdog limit
 *   memory_watch          crossings between two checks of the model's table
 *                         size against the items handed to it (0: none)
 *
 * Checks beyond the events:
 *   check_trim            1: compare trim_o of every pixel with the model
 *   no_timeouts           1: a column-timeout token is an error
 *   counter_floor = K MIN the last monitor frame of counter K shows at least MIN (list)
 *   status_held_floor     every STATUS readback shows at least this many entries held
 *   overtake_floor        at least this many register and as many pixel or core counter
 *                         readbacks leave ahead of an earlier read of another core
 *   exact_counters        1: every read of HITS_LOST, COLUMN_TIMEOUTS and COLUMN_RESYNCS
 *                         must be predicted exactly
 *   drop_balance          1: the last reads of LATE_DISCARDS and HITS_DROPPED must add up
 *                         to the hits missing from their events (window of one crossing)
 *   settled_drops         1: HITS_DROPPED, LATE_DISCARDS and the dropped counter of every
 *                         core must each be read or sent once no further drop can come
 *   monitor_timing        the testbench times monitor frames to the cycle of their choice,
 *                         those of HITS_STORED with 1 and of READBACK_DROPPED with 2 (3:
 *                         both). Every rising edge of disc_i is taken as a stored hit, so
 *                         the scenario has no reset, mask, injection or region overflow and
 *                         no hit in a disabled column, and every READBACK_DROPPED count comes
 *                         from a matrix read of a disabled column or outside the matrix
 *
 * Faults:
 *   token_upset = X       from crossing X on, the first time the upset core of the
 *                         testbench holds a token, its token state is cleared
 *   register_upset = X ADDR COPY BIT
 *                         bit BIT of copy COPY (0 to 2) of the triplicated register
 *                         at ADDR is flipped in the middle of crossing X (list, in
 *                         crossing order)
 */

#include "nd_stim.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_LINE 512
#define SETTLE_CROSSINGS 1024
#define SETTLE_MARGIN 64
#define MONITOR_COUNTERS 21
#define RELEASE_EDGES 17
#define BLACKOUT_MARGIN 64
#define LONG_TOT_MAX 30
#define PHASES 12
#define SAMPLE_PHASE 8
#define CLUSTER_SPREAD 3
/* A change at a phase other than 0 is passed as phase << CHANGE_PHASE_SHIFT | pixel * 2 + level */
#define CHANGE_PHASE_SHIFT 20

/* Registers */
enum {
  REG_TRIG_LATENCY = 0x01,
  REG_TRIG_WINDOW = 0x02,
  REG_TRIG_CONTROL = 0x03,
  REG_OUTPUT_MODE = 0x04,
  REG_STREAM_EVENTS = 0x05,
  REG_SERVICE_RATIO = 0x06,
  REG_BUILD_TIMEOUT = 0x07,
  REG_RESYNC_BOUND = 0x08,
  REG_COL_ENABLE_0 = 0x09,
  REG_CAL_CONTROL = 0x0D,
  REG_INJECT_ROW_MASK = 0x0E,
  REG_INJECT_COL_MASK = 0x0F,
  REG_PIX_ROW = 0x10,
  REG_PIX_PAIR = 0x11,
  REG_PIX_WRITE = 0x12,
  REG_PIX_READ = 0x13,
  REG_CORE_SELECT = 0x14,
  REG_CORE_READ = 0x15,
  REG_STATUS = 0x17,
  REG_MERGE_CONTROL = 0x18,
  REG_DATA_PACE = 0x19,
  REG_MONITOR_BASE = 0x40
};

enum { CODE_DATA, CODE_TRIGGER, CODE_BCR, CODE_ECR, CODE_SYNC, CODE_WRITE, CODE_READ, CODE_CAL };

enum { SHAPE_RANDOM, SHAPE_SQUARE, SHAPE_LINE };
enum { TRIG_NONE, TRIG_PERIODIC, TRIG_POISSON, TRIG_BURST, TRIG_PATTERN };

typedef struct {
  long crossing;
  long order;
  unsigned symbol;
} command_t;

typedef struct {
  int *item;
  int count;
  int size;
} bucket_t;

typedef struct {
  long start;
  long end;
} span_t;

typedef struct {
  long start;
  long end;
  int next;
} reservation_t;

/* A hit rises at phase of crossing and falls at fall_phase tot crossings
   later. A pulse line keeps its length in cycles and sets tot and fall_phase
   from it */
typedef struct {
  long crossing;
  int row;
  int col;
  int tot;
  int phase;
  int fall_phase;
  int cycles;
} hit_t;

/* Growable arrays */
#define PUSH(array, count, size, value)                                    \
  do {                                                                     \
    if ((count) == (size)) {                                               \
      (size) = (size) ? 2 * (size) : 16;                                   \
      (array) = (__typeof__(array))realloc((array), (size_t)(size) * sizeof(*(array))); \
      if (!(array)) {                                                      \
        fprintf(stderr, "nd_stim: out of memory\n");                       \
        exit(2);                                                           \
      }                                                                    \
    }                                                                      \
    (array)[(count)++] = (value);                                          \
  } while (0)

static struct {
  int rows;
  int cols;
  int chip_id;
  unsigned seed;
  long crossings;

  int has_latency, latency;
  int has_window, window;
  int has_self_trigger, self_trigger;
  int has_mode, lanes, raw, tot, prefix, bcid, l1id, fine_time, source_field;
  int has_merge_control, merge_control;
  int has_data_pace, data_pace;
  int has_stream_events, stream_events;
  int has_service_ratio, service_ratio;
  int has_build_timeout, build_timeout;
  int has_resync_bound, resync_bound;
  int has_col_enable;
  unsigned long long col_enable;
  int has_cal, cal_width, cal_step, cal_fine_phase;
  int has_row_mask, row_mask;
  int has_col_mask, col_mask;
  int has_pixel_all, pixel_all;
  double fine_fraction;
  int random_phase;
  int sweep_fine_time;
  int probe_phases;

  double hit_rate;
  int shape;
  double cluster_size;
  int tot_max;
  double long_fraction;
  int inject_tot;

  int trigger_mode;
  int trigger_period;
  double trigger_rate;
  int burst_size, burst_gap;
  int trigger_every;
  long trigger_start, trigger_end;
  int has_trigger_start, has_trigger_end;
  long trigger_limit;
  int line_direction;

  double pace;
  double jitter;
  int stall;
  int stall_max;
  long quiet;
  int memory_watch;
  long max_cycles;
  int check_trim;
  int no_timeouts;
  int monitor_timing;
  long counter_floor[MONITOR_COUNTERS];
  int status_held_floor;
  int overtake_floor;
  int exact_counters;
  int drop_balance;
  int settled_drops;
  int has_token_upset;
  long token_upset;
} cfg;

typedef struct {
  long crossing;
  int address;
  int copy;
  int bit;
} register_upset_t;
static register_upset_t *register_upsets;
static int register_upset_count, register_upset_size;

/* Lists from the scenario */
static hit_t *hits;
static int hit_count, hit_size;
static long *hit_all_at;
static int *hit_all_tot;
static int *hit_all_phase;
static int hit_all_count, hit_all_size, hit_all_tot_size, hit_all_phase_size;
static int *patterns;
static int pattern_count, pattern_size;
static long *trigger_at;
static int trigger_count, trigger_size;
static long *reset_at;
static int reset_count, reset_size;
static span_t *lock_drops;
static int lock_count, lock_size;
static span_t *holds;
static int hold_count, hold_size;
static unsigned *hold_lanes;
static int hold_lane_count, hold_lane_size;
static span_t *blackouts;
static int blackout_count, blackout_size;
static int *pixel_entries; /* row, col, byte */

/* Resets and lock drops at a cycle offset */
typedef struct {
  long at;
  int fall;
  int rise;
  long first;        /* first symbol crossing the chip takes afterwards */
  long fall_effect;  /* crossing before the first symbol a lock drop keeps out */
  int late;          /* cycles the strobe of the first symbol comes after the grid */
  int first_code;    /* BCR or ECR when that is the first symbol, else 0 */
} phase_t;
static phase_t *reset_phases;
static int reset_phase_count, reset_phase_size;
static phase_t *lock_phases;
static int lock_phase_count, lock_phase_size;
static span_t *trigger_gaps;
static int trigger_gap_count, trigger_gap_size;
static long core_read_span; /* crossings a core, summed over read_cores lines */
static long mode_sweep[3], latency_sweep[3];
static int has_mode_sweep, has_latency_sweep;
static int pixel_entry_count, pixel_entry_size;

/* Timed command lines, kept until the timeline is known */
typedef struct {
  char key[32];
  char text[MAX_LINE];
} timed_line_t;
static timed_line_t *timed;
static int timed_count, timed_size;

/* Timeline */
static command_t *commands;
static int command_count, command_size, command_head;
static long command_order;
static unsigned char *triggered;
static bucket_t *buckets;
static bucket_t *cycle_buckets;
static long horizon;
static long traffic_start;
static long end_crossing;
static unsigned char *pixel_config;
static long *busy_until;
static int *reservation_head;
static reservation_t *reservations;
static int reservation_count, reservation_size;
static int trigger_tag;
static int config_symbols;
static long settle_crossings;

/* Totals */
static long total_pulses, total_clusters, total_triggers, total_injections, skipped_injections;
static long skipped_pulses;
static long total_cycle_changes;
static int selected_pixels;

static int current_change_crossing = -1;
static int current_cycle_crossing = -1;

/* Random numbers, xorshift64* */
static uint64_t rng_state;

static uint64_t rng_next(void) {
  rng_state ^= rng_state >> 12;
  rng_state ^= rng_state << 25;
  rng_state ^= rng_state >> 27;
  return rng_state * 2685821657736338717ULL;
}

static double rng_unit(void) { return (double)(rng_next() >> 11) / 9007199254740992.0; }

static int rng_below(int limit) { return (int)(rng_next() % (uint64_t)limit); }

static long rng_poisson(double mean) {
  if (mean <= 0.0) return 0;
  if (mean > 30.0) {
    double u1 = rng_unit() + 1e-12;
    double u2 = rng_unit();
    double normal = sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
    long value = lround(mean + sqrt(mean) * normal);
    return value < 0 ? 0 : value;
  }
  double limit = exp(-mean);
  double product = rng_unit();
  long count = 0;
  while (product > limit) {
    product *= rng_unit();
    count++;
  }
  return count;
}

/* Symbols */
unsigned nd_stim_crc(unsigned bits) {
  unsigned crc = 0;
  for (int i = 11; i >= 0; i--) {
    unsigned feedback = ((crc >> 3) ^ (bits >> i)) & 1u;
    crc = (crc << 1) & 0xFu;
    if (feedback) crc ^= 0x3u;
  }
  return crc;
}

static unsigned make_symbol(unsigned code, unsigned data) {
  unsigned bits = ((code & 7u) << 9) | (data & 0x1FFu);
  return (bits << 4) | nd_stim_crc(bits);
}

static void queue_symbol(long crossing, long order, unsigned symbol) {
  command_t command = {crossing, order, symbol};
  PUSH(commands, command_count, command_size, command);
}

static unsigned target_bits(int chip, int broadcast) {
  return ((unsigned)(chip & 7) << 6) | ((unsigned)(broadcast & 1) << 5);
}

static void queue_write(long crossing, long *order, int chip, int broadcast, unsigned addr,
                        unsigned value) {
  queue_symbol(crossing, (*order)++,
               make_symbol(CODE_WRITE, target_bits(chip, broadcast) | ((addr >> 2) & 0x1F)));
  queue_symbol(crossing, (*order)++,
               make_symbol(CODE_DATA, ((addr & 3u) << 7) | ((value >> 9) & 0x7F)));
  queue_symbol(crossing, (*order)++, make_symbol(CODE_DATA, value & 0x1FF));
}

static void queue_read(long crossing, long *order, int chip, int broadcast, unsigned addr) {
  queue_symbol(crossing, (*order)++,
               make_symbol(CODE_READ, target_bits(chip, broadcast) | ((addr >> 2) & 0x1F)));
  queue_symbol(crossing, (*order)++, make_symbol(CODE_DATA, (addr & 3u) << 7));
}

static void queue_cal(long crossing, long *order, int chip, int broadcast, int digital,
                      unsigned delay) {
  queue_symbol(crossing, (*order)++,
               make_symbol(CODE_CAL, target_bits(chip, broadcast) | ((unsigned)digital << 4)));
  queue_symbol(crossing, (*order)++, make_symbol(CODE_DATA, delay & 0x1FF));
}

/* Configuration sequence, returns the number of symbols */
static int queue_config(long crossing, long order) {
  long start = order;
  int chip = cfg.chip_id;

  if (cfg.has_latency) queue_write(crossing, &order, chip, 0, REG_TRIG_LATENCY, cfg.latency);
  if (cfg.has_window) queue_write(crossing, &order, chip, 0, REG_TRIG_WINDOW, cfg.window - 1);
  if (cfg.has_self_trigger)
    queue_write(crossing, &order, chip, 0, REG_TRIG_CONTROL, cfg.self_trigger);
  if (cfg.has_mode) {
    unsigned lane_code = cfg.lanes == 4 ? 2 : cfg.lanes == 2 ? 1 : 0;
    unsigned mode = (unsigned)cfg.raw | ((unsigned)!cfg.tot << 1) | ((unsigned)cfg.prefix << 2) |
                    ((unsigned)cfg.bcid << 5) | ((unsigned)cfg.l1id << 6) | (lane_code << 7) |
                    ((unsigned)cfg.fine_time << 9) | ((unsigned)cfg.source_field << 10);
    queue_write(crossing, &order, chip, 0, REG_OUTPUT_MODE, mode);
  }
  if (cfg.has_merge_control)
    queue_write(crossing, &order, chip, 0, REG_MERGE_CONTROL, cfg.merge_control);
  if (cfg.has_data_pace) queue_write(crossing, &order, chip, 0, REG_DATA_PACE, cfg.data_pace);
  if (cfg.has_stream_events)
    queue_write(crossing, &order, chip, 0, REG_STREAM_EVENTS, cfg.stream_events);
  if (cfg.has_service_ratio)
    queue_write(crossing, &order, chip, 0, REG_SERVICE_RATIO, cfg.service_ratio);
  if (cfg.has_build_timeout)
    queue_write(crossing, &order, chip, 0, REG_BUILD_TIMEOUT, cfg.build_timeout);
  if (cfg.has_resync_bound)
    queue_write(crossing, &order, chip, 0, REG_RESYNC_BOUND, cfg.resync_bound);
  if (cfg.has_col_enable)
    for (int i = 0; i < 4; i++)
      queue_write(crossing, &order, chip, 0, REG_COL_ENABLE_0 + i,
                  (unsigned)(cfg.col_enable >> (16 * i)) & (i == 3 ? 0x3u : 0xFFFFu));
  if (cfg.has_cal)
    queue_write(crossing, &order, chip, 0, REG_CAL_CONTROL,
                (unsigned)(cfg.cal_width & 0xF) | ((unsigned)cfg.cal_step << 4) |
                    ((unsigned)(cfg.cal_fine_phase & 0xF) << 5));
  if (cfg.has_row_mask) queue_write(crossing, &order, chip, 0, REG_INJECT_ROW_MASK, cfg.row_mask);
  if (cfg.has_col_mask) queue_write(crossing, &order, chip, 0, REG_INJECT_COL_MASK, cfg.col_mask);

  if (cfg.has_pixel_all) {
    for (int pair = 0; pair < cfg.cols / 2; pair++) {
      queue_write(crossing, &order, chip, 0, REG_PIX_PAIR, 0x8000u | (unsigned)pair);
      queue_write(crossing, &order, chip, 0, REG_PIX_WRITE,
                  (unsigned)cfg.pixel_all | ((unsigned)cfg.pixel_all << 8));
    }
  }
  for (int i = 0; i < pixel_entry_count; i += 3) {
    int row = pixel_entries[i];
    int pair = pixel_entries[i + 1] / 2;
    unsigned low = pixel_config[row * cfg.cols + 2 * pair];
    unsigned high = pixel_config[row * cfg.cols + 2 * pair + 1];
    queue_write(crossing, &order, chip, 0, REG_PIX_ROW, (unsigned)row);
    queue_write(crossing, &order, chip, 0, REG_PIX_PAIR, (unsigned)pair);
    queue_write(crossing, &order, chip, 0, REG_PIX_WRITE, low | (high << 8));
  }

  /* Random selection, one PIX_ROW a row and one write a pair */
  if (cfg.fine_fraction > 0.0) {
    unsigned base = cfg.has_pixel_all ? (unsigned)cfg.pixel_all : 0;
    for (int row = 0; row < cfg.rows; row++) {
      int row_written = 0;
      for (int pair = 0; pair < cfg.cols / 2; pair++) {
        unsigned low = pixel_config[row * cfg.cols + 2 * pair];
        unsigned high = pixel_config[row * cfg.cols + 2 * pair + 1];
        if (low == base && high == base) continue;
        if (!row_written) queue_write(crossing, &order, chip, 0, REG_PIX_ROW, (unsigned)row);
        row_written = 1;
        queue_write(crossing, &order, chip, 0, REG_PIX_PAIR, (unsigned)pair);
        queue_write(crossing, &order, chip, 0, REG_PIX_WRITE, low | (high << 8));
      }
    }
  }
  return (int)(order - start);
}

/* Random fine_enable selection from a generator of its own, so that the
   hits and triggers of the scenario stay as they are without it */
static void select_fine_pixels(void) {
  uint64_t saved = rng_state;
  if (cfg.fine_fraction <= 0.0) return;
  rng_state ^= 0x2545F4914F6CDD1DULL;
  if (!rng_state) rng_state = 1;
  for (int p = 0; p < cfg.rows * cfg.cols; p++)
    if (rng_unit() < cfg.fine_fraction) pixel_config[p] |= 0x80u;
  rng_state = saved;
}

/* Parsing */
static char *trim(char *text) {
  while (*text == ' ' || *text == '\t') text++;
  char *end = text + strlen(text);
  while (end > text && (end[-1] == ' ' || end[-1] == '\t' || end[-1] == '\n' || end[-1] == '\r'))
    *--end = '\0';
  return text;
}

static int parse_target(const char *token, int *chip, int *broadcast) {
  *chip = cfg.chip_id;
  *broadcast = 0;
  if (!token || !*token) return 0;
  if (strcmp(token, "b") == 0) {
    *broadcast = 1;
    return 0;
  }
  char *end;
  long value = strtol(token, &end, 0);
  if (*end || value < 0 || value > 7) return -1;
  *chip = (int)value;
  return 0;
}

static int set_key(const char *key, char *value, const char *path, int line) {
  char *end = NULL;
  double number = strtod(value, &end);
  int numeric = end != value && *trim(end) == '\0';
  long whole = (long)number;

#define NUMBER(name, field)                                                              \
  if (strcmp(key, name) == 0) {                                                          \
    if (!numeric) goto bad;                                                              \
    field = whole;                                                                       \
    return 0;                                                                            \
  }
#define SETTING(name, flag, field)                                                       \
  if (strcmp(key, name) == 0) {                                                          \
    if (!numeric) goto bad;                                                              \
    flag = 1;                                                                            \
    field = whole;                                                                       \
    return 0;                                                                            \
  }

  NUMBER("rows", cfg.rows)
  NUMBER("cols", cfg.cols)
  NUMBER("chip_id", cfg.chip_id)
  NUMBER("seed", cfg.seed)
  NUMBER("crossings", cfg.crossings)
  SETTING("latency", cfg.has_latency, cfg.latency)
  SETTING("window", cfg.has_window, cfg.window)
  SETTING("self_trigger", cfg.has_self_trigger, cfg.self_trigger)
  SETTING("lanes", cfg.has_mode, cfg.lanes)
  SETTING("raw", cfg.has_mode, cfg.raw)
  SETTING("tot", cfg.has_mode, cfg.tot)
  SETTING("prefix", cfg.has_mode, cfg.prefix)
  SETTING("bcid", cfg.has_mode, cfg.bcid)
  SETTING("l1id", cfg.has_mode, cfg.l1id)
  SETTING("fine_time", cfg.has_mode, cfg.fine_time)
  SETTING("source_field", cfg.has_mode, cfg.source_field)
  SETTING("merge_control", cfg.has_merge_control, cfg.merge_control)
  SETTING("data_pace", cfg.has_data_pace, cfg.data_pace)
  SETTING("stream_events", cfg.has_stream_events, cfg.stream_events)
  SETTING("service_ratio", cfg.has_service_ratio, cfg.service_ratio)
  SETTING("build_timeout", cfg.has_build_timeout, cfg.build_timeout)
  SETTING("resync_bound", cfg.has_resync_bound, cfg.resync_bound)
  SETTING("cal_width", cfg.has_cal, cfg.cal_width)
  SETTING("cal_step", cfg.has_cal, cfg.cal_step)
  SETTING("cal_fine_phase", cfg.has_cal, cfg.cal_fine_phase)
  SETTING("inject_row_mask", cfg.has_row_mask, cfg.row_mask)
  SETTING("inject_col_mask", cfg.has_col_mask, cfg.col_mask)
  SETTING("pixel_all", cfg.has_pixel_all, cfg.pixel_all)
  NUMBER("tot_max", cfg.tot_max)
  NUMBER("inject_tot", cfg.inject_tot)
  NUMBER("trigger_period", cfg.trigger_period)
  NUMBER("burst_size", cfg.burst_size)
  NUMBER("burst_gap", cfg.burst_gap)
  NUMBER("trigger_every", cfg.trigger_every)
  SETTING("trigger_start", cfg.has_trigger_start, cfg.trigger_start)
  SETTING("trigger_end", cfg.has_trigger_end, cfg.trigger_end)
  NUMBER("stall", cfg.stall)
  NUMBER("stall_max", cfg.stall_max)
  NUMBER("quiet", cfg.quiet)
  NUMBER("memory_watch", cfg.memory_watch)
  NUMBER("max_cycles", cfg.max_cycles)
  NUMBER("check_trim", cfg.check_trim)
  NUMBER("no_timeouts", cfg.no_timeouts)
  NUMBER("monitor_timing", cfg.monitor_timing)
  NUMBER("status_held_floor", cfg.status_held_floor)
  NUMBER("overtake_floor", cfg.overtake_floor)
  NUMBER("exact_counters", cfg.exact_counters)
  NUMBER("drop_balance", cfg.drop_balance)
  NUMBER("settled_drops", cfg.settled_drops)
  SETTING("token_upset", cfg.has_token_upset, cfg.token_upset)
  NUMBER("trigger_limit", cfg.trigger_limit)
  NUMBER("random_phase", cfg.random_phase)
  NUMBER("sweep_fine_time", cfg.sweep_fine_time)
  NUMBER("probe_phases", cfg.probe_phases)
#undef NUMBER
#undef SETTING

  if (strcmp(key, "hit_rate") == 0 && numeric) {
    cfg.hit_rate = number;
    return 0;
  }
  if (strcmp(key, "cluster_size") == 0 && numeric) {
    cfg.cluster_size = number;
    return 0;
  }
  if (strcmp(key, "fine_fraction") == 0 && numeric && number >= 0.0 && number <= 1.0) {
    cfg.fine_fraction = number;
    return 0;
  }
  if (strcmp(key, "long_fraction") == 0 && numeric) {
    cfg.long_fraction = number;
    return 0;
  }
  if (strcmp(key, "trigger_rate") == 0 && numeric) {
    cfg.trigger_rate = number;
    return 0;
  }
  if (strcmp(key, "pace") == 0 && numeric) {
    cfg.pace = number;
    return 0;
  }
  if (strcmp(key, "jitter") == 0 && numeric) {
    cfg.jitter = number;
    return 0;
  }
  if (strcmp(key, "col_enable") == 0) {
    cfg.has_col_enable = 1;
    cfg.col_enable = strtoull(value, &end, 16);
    if (*end) goto bad;
    return 0;
  }
  if (strcmp(key, "cluster") == 0) {
    if (strcmp(value, "random") == 0) cfg.shape = SHAPE_RANDOM;
    else if (strcmp(value, "square") == 0) cfg.shape = SHAPE_SQUARE;
    else if (strcmp(value, "line") == 0) cfg.shape = SHAPE_LINE;
    else goto bad;
    return 0;
  }
  if (strcmp(key, "line_direction") == 0) {
    if (strcmp(value, "both") == 0) cfg.line_direction = 0;
    else if (strcmp(value, "vertical") == 0) cfg.line_direction = 1;
    else if (strcmp(value, "horizontal") == 0) cfg.line_direction = 2;
    else goto bad;
    return 0;
  }
  if (strcmp(key, "trigger_mode") == 0) {
    if (strcmp(value, "none") == 0) cfg.trigger_mode = TRIG_NONE;
    else if (strcmp(value, "periodic") == 0) cfg.trigger_mode = TRIG_PERIODIC;
    else if (strcmp(value, "poisson") == 0) cfg.trigger_mode = TRIG_POISSON;
    else if (strcmp(value, "burst") == 0) cfg.trigger_mode = TRIG_BURST;
    else if (strcmp(value, "pattern") == 0) cfg.trigger_mode = TRIG_PATTERN;
    else goto bad;
    return 0;
  }
  if (strcmp(key, "trigger_pattern") == 0) {
    char *token = strtok(value, " \t");
    while (token) {
      long pattern = strtol(token, &end, 16);
      if (*end || pattern < 0 || pattern > 15) goto bad;
      PUSH(patterns, pattern_count, pattern_size, (int)pattern);
      token = strtok(NULL, " \t");
    }
    return 0;
  }
  if (strcmp(key, "hit") == 0) {
    hit_t hit;
    char phase[16] = "";
    memset(&hit, 0, sizeof(hit));
    int fields = sscanf(value, "%ld %d %d %d %15s", &hit.crossing, &hit.row, &hit.col, &hit.tot,
                        phase);
    if (fields < 4) goto bad;
    if (strcmp(phase, "r") == 0) {
      hit.phase = -1;
    } else if (fields == 5) {
      hit.phase = (int)strtol(phase, &end, 10);
      if (*end || hit.phase < 0 || hit.phase >= PHASES) goto bad;
    }
    hit.fall_phase = hit.phase;
    PUSH(hits, hit_count, hit_size, hit);
    return 0;
  }
  if (strcmp(key, "pulse") == 0) {
    hit_t hit;
    memset(&hit, 0, sizeof(hit));
    if (sscanf(value, "%ld %d %d %d %d", &hit.crossing, &hit.phase, &hit.row, &hit.col,
               &hit.cycles) != 5 ||
        hit.phase < 0 || hit.phase >= PHASES || hit.cycles < 1)
      goto bad;
    hit.tot = (hit.phase + hit.cycles) / PHASES;
    hit.fall_phase = (hit.phase + hit.cycles) % PHASES;
    PUSH(hits, hit_count, hit_size, hit);
    return 0;
  }
  if (strcmp(key, "hit_box") == 0) {
    hit_t hit;
    int row, col, height, width, tot, phase = 0;
    memset(&hit, 0, sizeof(hit));
    int fields = sscanf(value, "%ld %d %d %d %d %d %d", &hit.crossing, &row, &col, &height, &width,
                        &tot, &phase);
    if (fields < 6 || phase < 0 || phase >= PHASES) goto bad;
    for (int r = row; r < row + height; r++)
      for (int c = col; c < col + width; c++) {
        hit.row = r;
        hit.col = c;
        hit.tot = tot;
        hit.phase = phase;
        hit.fall_phase = phase;
        PUSH(hits, hit_count, hit_size, hit);
      }
    return 0;
  }
  if (strcmp(key, "hit_all") == 0) {
    long at;
    int tot, phase = 0;
    int fields = sscanf(value, "%ld %d %d", &at, &tot, &phase);
    if (fields < 2 || phase < 0 || phase >= PHASES) goto bad;
    int count = hit_all_count;
    int phase_count = hit_all_count;
    PUSH(hit_all_at, hit_all_count, hit_all_size, at);
    PUSH(hit_all_tot, count, hit_all_tot_size, tot);
    PUSH(hit_all_phase, phase_count, hit_all_phase_size, phase);
    return 0;
  }
  if (strcmp(key, "counter_floor") == 0) {
    int counter;
    long floor;
    if (sscanf(value, "%d %ld", &counter, &floor) != 2 || counter < 0 || counter >= MONITOR_COUNTERS) goto bad;
    cfg.counter_floor[counter] = floor;
    return 0;
  }
  if (strcmp(key, "pixel") == 0) {
    int row, col, byte;
    if (sscanf(value, "%d %d %i", &row, &col, &byte) != 3) goto bad;
    PUSH(pixel_entries, pixel_entry_count, pixel_entry_size, row);
    PUSH(pixel_entries, pixel_entry_count, pixel_entry_size, col);
    PUSH(pixel_entries, pixel_entry_count, pixel_entry_size, byte);
    return 0;
  }
  if (strcmp(key, "trigger") == 0 || strcmp(key, "reset") == 0) {
    long at;
    if (sscanf(value, "%ld", &at) != 1) goto bad;
    if (key[0] == 't') PUSH(trigger_at, trigger_count, trigger_size, at);
    else PUSH(reset_at, reset_count, reset_size, at);
    return 0;
  }
  if (strcmp(key, "lock") == 0 || strcmp(key, "hold") == 0) {
    span_t span;
    unsigned lanes = 0xF;
    int fields = sscanf(value, "%ld %ld %x", &span.start, &span.end, &lanes);
    if (fields < 2 || (key[0] == 'l' && fields != 2) || lanes == 0 || lanes > 0xF) goto bad;
    if (key[0] == 'l') {
      PUSH(lock_drops, lock_count, lock_size, span);
    } else {
      PUSH(holds, hold_count, hold_size, span);
      PUSH(hold_lanes, hold_lane_count, hold_lane_size, lanes);
    }
    return 0;
  }
  if (strcmp(key, "reset_phase") == 0 || strcmp(key, "lock_phase") == 0) {
    phase_t phase;
    memset(&phase, 0, sizeof(phase));
    char first[8] = "";
    int fields = sscanf(value, "%ld %d %d %d %7s", &phase.at, &phase.fall, &phase.rise, &phase.late,
                        first);
    if (fields == 5 && strcmp(first, "bcr") == 0) phase.first_code = CODE_BCR;
    else if (fields == 5 && strcmp(first, "ecr") == 0) phase.first_code = CODE_ECR;
    else if (fields == 5) goto bad;
    if (fields < 3 || (fields >= 4 && key[0] == 'r') || phase.fall < 0 ||
        phase.rise <= phase.fall || phase.late < 0 || phase.late >= 12)
      goto bad;
    if (key[0] == 'r') PUSH(reset_phases, reset_phase_count, reset_phase_size, phase);
    else PUSH(lock_phases, lock_phase_count, lock_phase_size, phase);
    return 0;
  }
  if (strcmp(key, "register_upset") == 0) {
    register_upset_t upset;
    if (sscanf(value, "%ld %i %d %d", &upset.crossing, &upset.address, &upset.copy, &upset.bit) !=
            4 ||
        upset.copy < 0 || upset.copy > 2 || upset.bit < 0)
      goto bad;
    PUSH(register_upsets, register_upset_count, register_upset_size, upset);
    return 0;
  }
  if (strcmp(key, "reset_sweep") == 0) {
    long at, spacing;
    int count, first;
    if (sscanf(value, "%ld %ld %d %d", &at, &spacing, &count, &first) != 4 || count < 1 ||
        spacing < 1)
      goto bad;
    for (int i = 0; i < count; i++) {
      phase_t phase;
      memset(&phase, 0, sizeof(phase));
      phase.at = at + i * spacing;
      phase.fall = (7 + 13 * i) % 48;
      phase.rise = 96 + (first + i) % 48;
      PUSH(reset_phases, reset_phase_count, reset_phase_size, phase);
    }
    return 0;
  }
  if (strcmp(key, "mode_sweep") == 0 || strcmp(key, "latency_sweep") == 0) {
    long *sweep = key[0] == 'm' ? mode_sweep : latency_sweep;
    if (sscanf(value, "%ld %ld %ld", &sweep[0], &sweep[1], &sweep[2]) != 3 || sweep[2] < 1)
      goto bad;
    if (key[0] == 'm') has_mode_sweep = 1;
    else has_latency_sweep = 1;
    return 0;
  }
  if (strcmp(key, "read_cores") == 0) {
    long at, spacing = 0;
    if (sscanf(value, "%ld %ld", &at, &spacing) < 1 || spacing < 0) goto bad;
    core_read_span += spacing > 48 ? spacing : 48;
    core_read_span += 12;
  }
  if (strcmp(key, "write") == 0 || strcmp(key, "read") == 0 || strcmp(key, "cal") == 0 ||
      strcmp(key, "bcr") == 0 || strcmp(key, "ecr") == 0 || strcmp(key, "symbol") == 0 ||
      strcmp(key, "bad_symbol") == 0 || strcmp(key, "read_counters") == 0 ||
      strcmp(key, "read_registers") == 0 || strcmp(key, "read_cores") == 0 ||
      strcmp(key, "read_after") == 0 || strcmp(key, "matrix_reads") == 0) {
    timed_line_t entry;
    snprintf(entry.key, sizeof(entry.key), "%s", key);
    snprintf(entry.text, sizeof(entry.text), "%s", value);
    PUSH(timed, timed_count, timed_size, entry);
    return 0;
  }
  fprintf(stderr, "%s:%d: unknown key '%s'\n", path, line, key);
  return -1;
bad:
  fprintf(stderr, "%s:%d: bad value '%s' for '%s'\n", path, line, value, key);
  return -1;
}

/* Timed commands, once the start of traffic is known */
static int queue_timed_line(const char *key, char *text) {
  char *token[6] = {0};
  int count = 0;
  for (char *t = strtok(text, " \t"); t && count < 6; t = strtok(NULL, " \t")) token[count++] = t;
  if (count < 1) return -1;
  long at = traffic_start + strtol(token[0], NULL, 0);
  long order = command_order;
  int chip, broadcast;

  if (strcmp(key, "write") == 0) {
    if (count < 3 || parse_target(token[3], &chip, &broadcast)) return -1;
    queue_write(at, &order, chip, broadcast, (unsigned)strtoul(token[1], NULL, 0),
                (unsigned)strtoul(token[2], NULL, 0));
  } else if (strcmp(key, "read") == 0) {
    if (count < 2 || parse_target(token[2], &chip, &broadcast)) return -1;
    queue_read(at, &order, chip, broadcast, (unsigned)strtoul(token[1], NULL, 0));
  } else if (strcmp(key, "cal") == 0) {
    if (count < 3 || parse_target(token[3], &chip, &broadcast)) return -1;
    int digital = strcmp(token[2], "digital") == 0;
    if (!digital && strcmp(token[2], "analog") != 0) return -1;
    queue_cal(at, &order, chip, broadcast, digital, (unsigned)strtoul(token[1], NULL, 0));
  } else if (strcmp(key, "bcr") == 0) {
    queue_symbol(at, order++, make_symbol(CODE_BCR, 0));
  } else if (strcmp(key, "ecr") == 0) {
    queue_symbol(at, order++, make_symbol(CODE_ECR, 0));
  } else if (strcmp(key, "symbol") == 0 || strcmp(key, "bad_symbol") == 0) {
    if (count < 3) return -1;
    unsigned symbol =
        make_symbol((unsigned)strtoul(token[1], NULL, 0), (unsigned)strtoul(token[2], NULL, 0));
    if (key[0] == 'b') symbol ^= 0x5u;
    queue_symbol(at, order++, symbol);
  } else if (strcmp(key, "read_counters") == 0) {
    for (unsigned k = 0; k < 2 * MONITOR_COUNTERS; k++)
      queue_read(at, &order, cfg.chip_id, 0, REG_MONITOR_BASE + k);
  } else if (strcmp(key, "read_registers") == 0) {
    for (unsigned addr = 0; addr <= REG_STATUS; addr++) queue_read(at, &order, cfg.chip_id, 0, addr);
  } else if (strcmp(key, "read_cores") == 0) {
    long spacing = count > 1 ? strtol(token[1], NULL, 0) : 0;
    long core_at = at;
    queue_write(at, &order, cfg.chip_id, 0, REG_SERVICE_RATIO, 4);
    for (int row = 0; row < cfg.rows / 8; row++)
      for (int col = 0; col < cfg.cols / 8; col++, core_at += spacing) {
        queue_write(core_at, &order, cfg.chip_id, 0, REG_CORE_SELECT,
                    (unsigned)col | (unsigned)row << 6);
        queue_write(core_at, &order, cfg.chip_id, 0, REG_CORE_READ, 0);
        queue_write(core_at, &order, cfg.chip_id, 0, REG_CORE_READ, 1);
        queue_write(core_at, &order, cfg.chip_id, 0, REG_CORE_READ, 2);
      }
  } else if (strcmp(key, "matrix_reads") == 0) {
    if (count < 2) return -1;
    long reads = strtol(token[1], NULL, 0);
    for (long i = 0, counter = 0; i < reads; i++) {
      if (i % 3 == 2) {
        queue_write(at, &order, cfg.chip_id, 0, REG_PIX_READ, 0);
      } else {
        queue_write(at, &order, cfg.chip_id, 0, REG_CORE_READ, (unsigned)(counter++ % 3));
      }
    }
  }
  command_order = order;
  return 0;
}

static int queue_timed(void) {
  for (int i = 0; i < timed_count; i++) {
    char text[MAX_LINE];
    snprintf(text, sizeof(text), "%s", timed[i].text);
    if (queue_timed_line(timed[i].key, text)) {
      fprintf(stderr, "nd_stim: bad '%s = %s'\n", timed[i].key, timed[i].text);
      return -1;
    }
  }
  return 0;
}

static int compare_commands(const void *a, const void *b) {
  const command_t *x = (const command_t *)a;
  const command_t *y = (const command_t *)b;
  if (x->crossing != y->crossing) return x->crossing < y->crossing ? -1 : 1;
  return x->order < y->order ? -1 : x->order > y->order;
}

/* Hits */
static int in_blackout(long start, long end) {
  for (int i = 0; i < blackout_count; i++)
    if (start < blackouts[i].end && end >= blackouts[i].start) return 1;
  return 0;
}

static int reserved(int pixel, long start, long end) {
  for (int r = reservation_head[pixel]; r >= 0; r = reservations[r].next)
    if (start <= reservations[r].end + 1 && end + 1 >= reservations[r].start) return 1;
  return 0;
}

static void add_change(long crossing, int pixel, int level) {
  if (crossing < 0 || crossing >= horizon) return;
  bucket_t *bucket = &buckets[crossing];
  PUSH(bucket->item, bucket->count, bucket->size, pixel * 2 + level);
}

/* Changes at phase 0 keep the per-crossing path, the others go to the
   crossing's own list, which the testbench drives cycle by cycle */
static void add_change_at(long crossing, int phase, int pixel, int level) {
  if (phase == 0) {
    add_change(crossing, pixel, level);
    return;
  }
  if (crossing < 0 || crossing >= horizon) return;
  bucket_t *bucket = &cycle_buckets[crossing];
  PUSH(bucket->item, bucket->count, bucket->size,
       (phase << CHANGE_PHASE_SHIFT) | (pixel * 2 + level));
  total_cycle_changes++;
}

/* The crossing whose sample first sees a change at this phase */
static long sampled(long crossing, int phase) { return crossing + (phase > SAMPLE_PHASE); }

/* A pulse rises at a phase of start and falls at a phase of end, and is low
   for at least one crossing sample before another pulse of the pixel */
static int add_pulse_at(int pixel, long start, int rise_phase, long end, int fall_phase,
                        int forced) {
  long first = sampled(start, rise_phase);
  long last = sampled(end, fall_phase);
  if (end + 1 >= horizon) return 0;
  if (!forced) {
    if (first < busy_until[pixel] || reserved(pixel, first, last)) {
      skipped_pulses++;
      return 0;
    }
    busy_until[pixel] = last + 1;
  }
  add_change_at(start, rise_phase, pixel, 1);
  add_change_at(end, fall_phase, pixel, 0);
  total_pulses++;
  return 1;
}

/* A pulse is high from start for length crossings, then low for at least one */
static int add_pulse(int pixel, long start, int length, int forced) {
  return add_pulse_at(pixel, start, 0, start + length, 0, forced);
}

static int random_tot(void) {
  if (cfg.long_fraction > 0.0 && rng_unit() < cfg.long_fraction)
    return 16 + rng_below(LONG_TOT_MAX - 15);
  return 1 + rng_below(cfg.tot_max < 1 ? 1 : cfg.tot_max);
}

static void add_cluster(long crossing) {
  int rows = cfg.rows;
  int cols = cfg.cols;
  int size = 1 + (int)rng_poisson(cfg.cluster_size - 1.0);
  int pixel_row[64];
  int pixel_col[64];
  int count = 0;
  int row = rng_below(rows);
  int col = rng_below(cols);

  if (size > 64) size = 64;
  if (cfg.shape == SHAPE_SQUARE) {
    int side = (int)lround(sqrt(cfg.cluster_size));
    if (side < 1) side = 1;
    for (int i = 0; i < side; i++)
      for (int j = 0; j < side; j++)
        if (row + i < rows && col + j < cols && count < 64) {
          pixel_row[count] = row + i;
          pixel_col[count++] = col + j;
        }
  } else if (cfg.shape == SHAPE_LINE) {
    int vertical = rng_below(2);
    if (cfg.line_direction) vertical = cfg.line_direction == 1;
    for (int i = 0; i < size; i++) {
      int r = row + (vertical ? i : 0);
      int c = col + (vertical ? 0 : i);
      if (r < rows && c < cols) {
        pixel_row[count] = r;
        pixel_col[count++] = c;
      }
    }
  } else {
    pixel_row[count] = row;
    pixel_col[count++] = col;
    for (int tries = 0; count < size && tries < 8 * size; tries++) {
      int base = rng_below(count);
      int direction = rng_below(4);
      int r = pixel_row[base] + (direction == 0) - (direction == 1);
      int c = pixel_col[base] + (direction == 2) - (direction == 3);
      int seen = r < 0 || c < 0 || r >= rows || c >= cols;
      for (int i = 0; i < count && !seen; i++) seen = pixel_row[i] == r && pixel_col[i] == c;
      if (seen) continue;
      pixel_row[count] = r;
      pixel_col[count++] = c;
    }
  }
  /* The random phases are drawn only when asked for, so that scenarios
     without them keep their random sequence */
  int cluster_phase = cfg.random_phase ? rng_below(PHASES) : 0;
  for (int i = 0; i < count; i++) {
    int tot = random_tot();
    if (cfg.random_phase) {
      int rise = cluster_phase + rng_below(CLUSTER_SPREAD);
      int fall = rng_below(PHASES);
      if (rise >= PHASES) rise = PHASES - 1;
      if (in_blackout(crossing, crossing + tot + 1)) continue;
      add_pulse_at(pixel_row[i] * cols + pixel_col[i], crossing, rise, crossing + tot, fall, 0);
      continue;
    }
    if (in_blackout(crossing, crossing + tot)) continue;
    add_pulse(pixel_row[i] * cols + pixel_col[i], crossing, tot, 0);
  }
  total_clusters++;
}

static void reserve(int pixel, long start, int length) {
  reservation_t entry = {start, start + length, reservation_head[pixel]};
  PUSH(reservations, reservation_count, reservation_size, entry);
  reservation_head[pixel] = reservation_count - 1;
}

static void build_hits(void) {
  for (int i = 0; i < hit_count; i++) {
    int pixel = hits[i].row * cfg.cols + hits[i].col;
    long at = traffic_start + hits[i].crossing;
    long first;

    /* Phase drawn from the run's generator */
    if (hits[i].phase < 0) {
      hits[i].phase = rng_below(PHASES);
      hits[i].fall_phase = hits[i].phase;
      printf("nd_stim: hit of row %d, column %d in crossing %ld rises at phase %d\n",
             hits[i].row, hits[i].col, at, hits[i].phase);
    }
    first = sampled(at, hits[i].phase);
    long end = at + hits[i].tot;
    add_pulse_at(pixel, at, hits[i].phase, end, hits[i].fall_phase, 1);
    reserve(pixel, first, (int)(sampled(end, hits[i].fall_phase) - first));
  }
  for (int i = 0; i < hit_all_count; i++) {
    long at = traffic_start + hit_all_at[i];
    int phase = hit_all_phase[i];
    for (int pixel = 0; pixel < cfg.rows * cfg.cols; pixel++) {
      add_pulse_at(pixel, at, phase, at + hit_all_tot[i], phase, 1);
      reserve(pixel, sampled(at, phase), hit_all_tot[i]);
    }
  }

  if (cfg.hit_rate <= 0.0) return;
  double area = (double)cfg.rows * cfg.cols * 2.5e-5;
  double clusters = cfg.hit_rate * 1e9 * area * 25e-9 / (cfg.cluster_size < 1 ? 1 : cfg.cluster_size);
  for (long crossing = traffic_start; crossing < traffic_start + cfg.crossings; crossing++) {
    long count = rng_poisson(clusters);
    for (long i = 0; i < count; i++) add_cluster(crossing);
  }
}

/* Triggers */
static int in_trigger_gap(long crossing);

/* A fixed number of Poisson triggers, drawn before the hits from their own
   generator, so that the hit traffic can end with the last trigger */
static void draw_trigger_limit(void) {
  uint64_t saved = rng_state;
  long start = cfg.has_trigger_start ? cfg.trigger_start : cfg.latency + cfg.window - 1;
  double chance = cfg.trigger_rate * 0.025;
  long at = start;
  long drawn = 0;

  rng_state ^= 0x5851F42D4C957F2DULL;
  if (!rng_state) rng_state = 1;
  for (; drawn < cfg.trigger_limit; at++) {
    if (rng_unit() < chance) {
      PUSH(trigger_at, trigger_count, trigger_size, at);
      drawn++;
    }
  }
  rng_state = saved;
  cfg.trigger_mode = TRIG_NONE;
  cfg.crossings = at + 16;
  cfg.has_trigger_end = 1;
  cfg.trigger_end = at;
}

static void set_trigger(long crossing) {
  if (crossing < traffic_start || crossing + 4 >= horizon) return;
  if (in_trigger_gap(crossing)) return;
  if (!triggered[crossing]) total_triggers++;
  triggered[crossing] = 1;
}

static void build_triggers(void) {
  long start = traffic_start + cfg.trigger_start;
  long end = traffic_start + cfg.trigger_end;

  for (int i = 0; i < trigger_count; i++) set_trigger(traffic_start + trigger_at[i]);
  switch (cfg.trigger_mode) {
    case TRIG_PERIODIC:
      for (long t = start; t < end; t += cfg.trigger_period > 0 ? cfg.trigger_period : 1)
        if (!in_blackout(t, t)) set_trigger(t);
      break;
    case TRIG_POISSON: {
      double chance = cfg.trigger_rate * 0.025;
      for (long t = start; t < end; t++)
        if (rng_unit() < chance && !in_blackout(t, t)) set_trigger(t);
      break;
    }
    case TRIG_BURST:
      for (long t = start; t < end; t += cfg.burst_gap > 0 ? cfg.burst_gap : 1)
        for (int i = 0; i < cfg.burst_size; i++)
          if (!in_blackout(t + i, t + i)) set_trigger(t + i);
      break;
    case TRIG_PATTERN: {
      int index = 0;
      long first = (start + 3) / 4 * 4;
      for (long s = first; s + 4 <= end; s += 4L * (cfg.trigger_every > 0 ? cfg.trigger_every : 1)) {
        int pattern = pattern_count ? patterns[index++ % pattern_count] : 0xF;
        for (int bit = 3; bit >= 0; bit--)
          if ((pattern >> bit) & 1) {
            long t = s + (3 - bit);
            if (!in_blackout(t, t)) set_trigger(t);
          }
      }
      break;
    }
    default:
      break;
  }
}

/* Symbol crossings, probes and trigger gaps of the offset resets and lock drops */
static long ceil_periods(long cycles) { return (cycles + 47) / 48; }

static int plan_phases(void) {
  for (int i = 0; i < reset_phase_count; i++) {
    phase_t *phase = &reset_phases[i];
    phase->at = (traffic_start + phase->at + 3) / 4 * 4;
    /* The internal reset ends at the 17th edge after the rise */
    phase->first = phase->at + 4 * ceil_periods(phase->rise + RELEASE_EDGES);
    if (phase->first + 600 > end_crossing) end_crossing = phase->first + 600;
    if (cfg.probe_phases && phase->first + 640 + 4L * config_symbols > end_crossing)
      end_crossing = phase->first + 640 + 4L * config_symbols;
  }
  for (int i = 0; i < lock_phase_count; i++) {
    phase_t *phase = &lock_phases[i];
    int fall = phase->fall % 48, rise = phase->rise % 48;
    /* A lock change one or two cycles before a strobe is left out, because the
       specification fixes the outcome only from three cycles on */
    if (fall == 0 || fall == 47 || rise == 46) {
      fprintf(stderr, "nd_stim: lock_phase offsets %d and %d fall next to a strobe\n", phase->fall,
              phase->rise);
      return -1;
    }
    phase->at = (traffic_start + phase->at + 3) / 4 * 4;
    phase->fall_effect = phase->at + 4 * ceil_periods(phase->fall + 2) - 1;
    phase->first = phase->at + 4 * ceil_periods(phase->rise + 3);
    if (phase->first + 256 > end_crossing) end_crossing = phase->first + 256;
  }
  return 0;
}

static void queue_phases(void) {
  int latency = cfg.has_latency ? cfg.latency : 500;
  for (int i = 0; i < reset_phase_count; i++) {
    phase_t *phase = &reset_phases[i];
    long order = -900000 + i * 10000;
    span_t gap = {phase->first - 4, phase->first - 1};
    queue_read(phase->first, &order, cfg.chip_id, 0, REG_TRIG_LATENCY);
    queue_config(phase->first, order);
    PUSH(trigger_gaps, trigger_gap_count, trigger_gap_size, gap);
    for (int j = 0; j < 16 && !cfg.has_latency && !cfg.has_window; j++) {
      hit_t hit;
      memset(&hit, 0, sizeof(hit));
      int pixel = (j * 37 + i * 11) % (cfg.rows * cfg.cols);
      hit.crossing = phase->first + 8 + j - traffic_start;
      hit.row = pixel / cfg.cols;
      hit.col = pixel % cfg.cols;
      hit.tot = 1 + j % 4;
      if (cfg.probe_phases) hit.phase = hit.fall_phase = (j * 5 + i) % PHASES;
      PUSH(hits, hit_count, hit_size, hit);
      long at = hit.crossing + 500;
      PUSH(trigger_at, trigger_count, trigger_size, at);
    }
    if (!cfg.probe_phases || cfg.has_latency || cfg.has_window) continue;

    /* Probes that rise across the first crossings the chip samples, and
       probes once the configuration is written again, so that their pixels
       are selected once more */
    long configured = phase->first + 4L * (config_symbols + 2) + 16;
    for (int j = 0; j < 20; j++) {
      hit_t hit;
      memset(&hit, 0, sizeof(hit));
      int pixel = (j * 41 + i * 17 + 5) % (cfg.rows * cfg.cols);
      hit.crossing = (j < 4 ? phase->first + j : configured + j) - traffic_start;
      hit.row = pixel / cfg.cols;
      hit.col = pixel % cfg.cols;
      hit.tot = 1 + j % 3;
      hit.phase = hit.fall_phase = (j * 7 + i * 3) % PHASES;
      PUSH(hits, hit_count, hit_size, hit);
      long at = hit.crossing + 500 + (hit.phase > SAMPLE_PHASE);
      PUSH(trigger_at, trigger_count, trigger_size, at);
    }
  }
  for (int i = 0; i < lock_phase_count; i++) {
    phase_t *phase = &lock_phases[i];
    if (phase->first_code) {
      span_t gap = {phase->first - 4, phase->first - 1};
      PUSH(trigger_gaps, trigger_gap_count, trigger_gap_size, gap);
      queue_symbol(phase->first, -800000 + i, make_symbol((unsigned)phase->first_code, 0));
    }
    for (int j = 0; j < 4 && !phase->first_code; j++) {
      long t = phase->first - 4 + j;
      long at = t - traffic_start;
      PUSH(trigger_at, trigger_count, trigger_size, at);
      if (t - latency < traffic_start) continue;
      hit_t hit;
      memset(&hit, 0, sizeof(hit));
      int pixel = (j * 53 + i * 7 + 3) % (cfg.rows * cfg.cols);
      hit.crossing = t - latency - traffic_start;
      hit.row = pixel / cfg.cols;
      hit.col = pixel % cfg.cols;
      hit.tot = 2 + j;
      if (cfg.probe_phases) hit.phase = hit.fall_phase = (j * 3 + i) % (SAMPLE_PHASE + 1);
      PUSH(hits, hit_count, hit_size, hit);
    }
    /* A late strobe also gets probe hits from the crossing before it to the
       third after it, each alone in the window of its own trigger. With
       probe_phases they come for every strobe, and the first rises in one of
       the cycles that the late strobe adds to the crossing before it */
    for (int j = -1; j <= 3 && (phase->late > 0 || cfg.probe_phases); j++) {
      hit_t hit;
      memset(&hit, 0, sizeof(hit));
      int pixel = (j * 29 + i * 13 + 40) % (cfg.rows * cfg.cols);
      hit.crossing = phase->first + j - traffic_start;
      hit.row = pixel / cfg.cols;
      hit.col = pixel % cfg.cols;
      hit.tot = 1 + (j + 1) % 3;
      if (cfg.probe_phases) {
        hit.phase = hit.fall_phase = (j * 5 + i * 7 + 12) % PHASES;
        if (j < 0 && phase->late > 0) hit.phase = PHASES + i % phase->late;
      }
      PUSH(hits, hit_count, hit_size, hit);
      long at = hit.crossing + latency;
      PUSH(trigger_at, trigger_count, trigger_size, at);
      if (hit.phase <= SAMPLE_PHASE) continue;
      at++;
      PUSH(trigger_at, trigger_count, trigger_size, at);
    }
  }
}

static int in_trigger_gap(long crossing) {
  for (int i = 0; i < trigger_gap_count; i++)
    if (crossing >= trigger_gaps[i].start && crossing <= trigger_gaps[i].end) return 1;
  return 0;
}

/* Random mode and latency writes */
static void queue_sweeps(void) {
  static const int events[] = {0, 1, 2, 3, 5, 8, 16, 64, 255};
  long order = 2000000;
  if (has_mode_sweep) {
    for (long at = mode_sweep[0]; at < mode_sweep[1]; at += mode_sweep[2]) {
      unsigned lanes = (unsigned)rng_below(3);
      unsigned prefix = (unsigned)rng_below(8);
      unsigned mode = (unsigned)rng_below(2) | (unsigned)rng_below(2) << 1 | prefix << 2 |
                      (unsigned)rng_below(2) << 5 | (unsigned)rng_below(2) << 6 | lanes << 7;
      int count = rng_below(2) ? events[rng_below(9)] : 1 + rng_below(255);
      if (cfg.sweep_fine_time) mode |= (unsigned)rng_below(2) << 9;
      queue_write(traffic_start + at, &order, cfg.chip_id, 0, REG_OUTPUT_MODE, mode);
      queue_write(traffic_start + at, &order, cfg.chip_id, 0, REG_STREAM_EVENTS, (unsigned)count);
    }
  }
  if (has_latency_sweep) {
    int step = 0;
    for (long at = latency_sweep[0]; at < latency_sweep[1]; at += latency_sweep[2], step++) {
      int latency = step % 4 == 0 ? 1000 : step % 4 == 2 ? 16 : 16 + rng_below(985);
      int window = 1 + rng_below(4);
      printf("nd_stim: latency %d and window %d written from crossing %ld\n", latency, window,
             traffic_start + at);
      queue_write(traffic_start + at, &order, cfg.chip_id, 0, REG_TRIG_LATENCY, (unsigned)latency);
      queue_write(traffic_start + at, &order, cfg.chip_id, 0, REG_TRIG_WINDOW,
                  (unsigned)window - 1);
    }
  }
}

static long sweep_symbols(void) {
  long symbols = 0;
  if (has_mode_sweep) symbols += 6 * ((mode_sweep[1] - mode_sweep[0]) / mode_sweep[2] + 1);
  if (has_latency_sweep)
    symbols += 6 * ((latency_sweep[1] - latency_sweep[0]) / latency_sweep[2] + 1);
  return symbols;
}

static void defaults(void) {
  memset(&cfg, 0, sizeof(cfg));
  cfg.chip_id = 3;
  cfg.seed = 1;
  cfg.crossings = 2000;
  cfg.latency = 500;
  cfg.window = 1;
  cfg.lanes = 1;
  cfg.tot = 1;
  cfg.bcid = 1;
  cfg.l1id = 1;
  cfg.build_timeout = 4095;
  cfg.shape = SHAPE_RANDOM;
  cfg.cluster_size = 4.0;
  cfg.tot_max = 15;
  cfg.long_fraction = 0.05;
  cfg.inject_tot = 5;
  cfg.trigger_period = 40;
  cfg.trigger_rate = 1.0;
  cfg.burst_size = 8;
  cfg.burst_gap = 200;
  cfg.trigger_every = 1;
  cfg.pace = 24.75;
  cfg.jitter = 0.25;
  cfg.stall_max = 64;
}

int nd_stim_open(const char *path, int rows, int cols, int run_seed) {
  FILE *file = fopen(path, "r");
  char line[MAX_LINE];
  int number = 0;
  int status = 0;

  defaults();
  if (!file) {
    fprintf(stderr, "nd_stim: cannot open scenario '%s'\n", path);
    return -1;
  }
  while (fgets(line, sizeof(line), file)) {
    number++;
    char *hash = strchr(line, '#');
    if (hash) *hash = '\0';
    char *text = trim(line);
    if (!*text) continue;
    char *equal = strchr(text, '=');
    if (!equal) {
      fprintf(stderr, "%s:%d: no '=' in line\n", path, number);
      status = -1;
      continue;
    }
    *equal = '\0';
    if (set_key(trim(text), trim(equal + 1), path, number)) status = -1;
  }
  fclose(file);
  if (status) return -1;

  if (cfg.rows != rows || cfg.cols != cols) {
    fprintf(stderr, "nd_stim: scenario is %dx%d, build is %dx%d\n", cfg.rows, cfg.cols, rows, cols);
    return -1;
  }
  if (cfg.latency < 16 || cfg.latency > 1000 || cfg.window < 1 || cfg.window > 4 ||
      (cfg.lanes != 1 && cfg.lanes != 2 && cfg.lanes != 4)) {
    fprintf(stderr, "nd_stim: latency, window or lanes out of range\n");
    return -1;
  }
  for (int i = 0; i < hit_count; i++)
    if (hits[i].row < 0 || hits[i].row >= rows || hits[i].col < 0 || hits[i].col >= cols ||
        (hits[i].tot < 1 && hits[i].cycles < 1)) {
      fprintf(stderr, "nd_stim: hit %d outside the matrix\n", i);
      return -1;
    }

  cfg.seed += (unsigned)run_seed;
  rng_state = 0x9E3779B97F4A7C15ULL ^ ((uint64_t)cfg.seed * 0xD1B54A32D192ED03ULL);
  if (!rng_state) rng_state = 1;

  /* Pixel configuration shadow */
  pixel_config = (unsigned char *)calloc((size_t)rows * cols, 1);
  busy_until = (long *)calloc((size_t)rows * cols, sizeof(long));
  reservation_head = (int *)malloc((size_t)rows * cols * sizeof(int));
  for (int p = 0; p < rows * cols; p++) {
    reservation_head[p] = -1;
    if (cfg.has_pixel_all) pixel_config[p] = (unsigned char)cfg.pixel_all;
  }
  for (int i = 0; i < pixel_entry_count; i += 3) {
    int row = pixel_entries[i], col = pixel_entries[i + 1];
    if (row < 0 || row >= rows || col < 0 || col >= cols) {
      fprintf(stderr, "nd_stim: pixel line outside the matrix\n");
      return -1;
    }
    pixel_config[row * cols + col] = (unsigned char)pixel_entries[i + 2];
  }
  select_fine_pixels();

  if (cfg.trigger_limit > 0) {
    if (cfg.trigger_mode != TRIG_POISSON || cfg.trigger_rate <= 0.0) {
      fprintf(stderr, "nd_stim: trigger_limit needs Poisson triggers\n");
      return -1;
    }
    draw_trigger_limit();
  }
  for (int i = 0; i < timed_count; i++) {
    char *rest;
    long offset;
    char text[MAX_LINE];
    if (strcmp(timed[i].key, "read_after") != 0) continue;
    offset = strtol(timed[i].text, &rest, 0);
    snprintf(text, sizeof(text), "%ld%s", cfg.crossings + offset, rest);
    snprintf(timed[i].text, sizeof(timed[i].text), "%s", text);
    snprintf(timed[i].key, sizeof(timed[i].key), "read");
  }

  /* Timeline */
  config_symbols = queue_config(0, -1000000);
  int settle = cfg.has_latency || cfg.has_window;
  settle_crossings = settle ? SETTLE_CROSSINGS + SETTLE_MARGIN : 16;
  traffic_start = ((4L * config_symbols + settle_crossings) + 3) / 4 * 4;
  if (!cfg.has_trigger_start) cfg.trigger_start = cfg.latency + cfg.window - 1;
  if (!cfg.has_trigger_end) cfg.trigger_end = cfg.crossings + cfg.latency + cfg.window;
  end_crossing = traffic_start + cfg.crossings;
  if (traffic_start + cfg.trigger_end > end_crossing) end_crossing = traffic_start + cfg.trigger_end;
  for (int i = 0; i < timed_count; i++) {
    long at = traffic_start + strtol(timed[i].text, NULL, 0) + 256;
    if (at > end_crossing) end_crossing = at;
  }
  if (plan_phases()) return -1;
  end_crossing = (end_crossing + 64 + 3) / 4 * 4;
  horizon = end_crossing + 4096 + 4L * (3L * timed_count + 3L * config_symbols + 200L * timed_count);
  horizon += core_read_span * (rows / 8) * (cols / 8) +
             4L * (sweep_symbols() + (2L + config_symbols) * reset_phase_count);

  /* Reset and lock gaps, with the configuration again after each reset */
  for (int i = 0; i < reset_count; i++) {
    long at = (traffic_start + reset_at[i] + 3) / 4 * 4;
    reset_at[i] = at;
    int symbols = queue_config(at, -500000 + i * 10000);
    span_t gap = {at - BLACKOUT_MARGIN, at + 4L * symbols + settle_crossings + 8};
    PUSH(blackouts, blackout_count, blackout_size, gap);
  }
  for (int i = 0; i < lock_count; i++) {
    lock_drops[i].start = (traffic_start + lock_drops[i].start) / 4 * 4 + 2;
    lock_drops[i].end = (traffic_start + lock_drops[i].end) / 4 * 4 + 2;
    span_t gap = {lock_drops[i].start - BLACKOUT_MARGIN, lock_drops[i].end + BLACKOUT_MARGIN};
    PUSH(blackouts, blackout_count, blackout_size, gap);
  }
  for (int i = 0; i < hold_count; i++) {
    holds[i].start += traffic_start;
    holds[i].end += traffic_start;
  }
  queue_phases();
  queue_sweeps();
  command_order = 0;
  if (queue_timed()) return -1;
  qsort(commands, (size_t)command_count, sizeof(command_t), compare_commands);

  buckets = (bucket_t *)calloc((size_t)horizon, sizeof(bucket_t));
  cycle_buckets = (bucket_t *)calloc((size_t)horizon, sizeof(bucket_t));
  triggered = (unsigned char *)calloc((size_t)horizon, 1);
  build_hits();
  build_triggers();

  /* Run long enough to send every queued command */
  long pending = 0;
  for (long s = 0; pending < command_count && s + 4 < horizon; s += 4) {
    int busy = 0;
    for (long t = s - 4; t < s; t++) busy |= t >= 0 && triggered[t];
    if (!busy && commands[pending].crossing <= s) pending++;
    if (pending == command_count && s + 256 > end_crossing) end_crossing = (s + 256 + 3) / 4 * 4;
  }
  if (pending < command_count || end_crossing + 4096 > horizon) {
    fprintf(stderr, "nd_stim: the commands do not fit in the run\n");
    return -1;
  }

  if (!cfg.quiet) {
    cfg.quiet = 6000;
    if (cfg.pace * 40 > cfg.quiet) cfg.quiet = (long)(cfg.pace * 40);
    if (cfg.build_timeout + 3000 > cfg.quiet) cfg.quiet = cfg.build_timeout + 3000;
  }
  if (!cfg.max_cycles) cfg.max_cycles = 24 * horizon + 4 * cfg.quiet + 200000;

  printf("nd_stim: scenario %s, %dx%d, seed %u, traffic from crossing %ld, end %ld\n", path, rows,
         cols, cfg.seed, traffic_start, end_crossing);
  printf("nd_stim: %d configuration symbols, %d queued symbols, %ld pulses, %ld triggers\n",
         config_symbols, command_count, total_pulses, total_triggers);
  for (int p = 0; p < rows * cols; p++) selected_pixels += (pixel_config[p] & 0x80u) != 0;
  if (selected_pixels || total_cycle_changes)
    printf("nd_stim: %d pixels with fine_enable, %ld changes off phase 0\n", selected_pixels,
           total_cycle_changes);
  return 0;
}

int nd_stim_value(const char *name) {
  if (strcmp(name, "chip_id") == 0) return cfg.chip_id;
  if (strcmp(name, "seed") == 0) return (int)cfg.seed;
  if (strcmp(name, "pace_x100") == 0) return (int)lround(cfg.pace * 100.0);
  if (strcmp(name, "jitter_pct") == 0) return (int)lround(cfg.jitter * 100.0);
  if (strcmp(name, "stall_permille") == 0) return cfg.stall;
  if (strcmp(name, "stall_max") == 0) return cfg.stall_max < 1 ? 1 : cfg.stall_max;
  if (strcmp(name, "end_crossing") == 0) return (int)end_crossing;
  if (strcmp(name, "traffic_start") == 0) return (int)traffic_start;
  if (strcmp(name, "quiet") == 0) return (int)cfg.quiet;
  if (strcmp(name, "memory_watch") == 0) return cfg.memory_watch;
  if (strcmp(name, "max_cycles") == 0) return (int)cfg.max_cycles;
  if (strcmp(name, "inject_tot") == 0) return cfg.inject_tot;
  if (strcmp(name, "check_trim") == 0) return cfg.check_trim;
  if (strcmp(name, "no_timeouts") == 0) return cfg.no_timeouts;
  if (strcmp(name, "monitor_timing") == 0) return cfg.monitor_timing;
  if (strcmp(name, "status_held_floor") == 0) return cfg.status_held_floor;
  if (strcmp(name, "overtake_floor") == 0) return cfg.overtake_floor;
  if (strcmp(name, "exact_counters") == 0) return cfg.exact_counters;
  if (strcmp(name, "drop_balance") == 0) return cfg.drop_balance;
  if (strcmp(name, "settled_drops") == 0) return cfg.settled_drops;
  if (strcmp(name, "build_timeout") == 0) return cfg.has_build_timeout ? cfg.build_timeout : 4095;
  if (strcmp(name, "resync_bound") == 0) return cfg.has_resync_bound ? cfg.resync_bound : 1024;
  if (strcmp(name, "token_upset") == 0)
    return cfg.has_token_upset ? (int)(traffic_start + cfg.token_upset) : -1;
  if (strcmp(name, "register_upsets") == 0) return register_upset_count;
  {
    int counter;
    int index;
    if (sscanf(name, "counter_floor_%d", &counter) == 1 && counter >= 0 && counter < MONITOR_COUNTERS)
      return (int)cfg.counter_floor[counter];
    if (sscanf(name, "register_upset_crossing_%d", &index) == 1 && index >= 0 &&
        index < register_upset_count)
      return (int)(traffic_start + register_upsets[index].crossing);
    if (sscanf(name, "register_upset_address_%d", &index) == 1 && index >= 0 &&
        index < register_upset_count)
      return register_upsets[index].address;
    if (sscanf(name, "register_upset_copy_%d", &index) == 1 && index >= 0 &&
        index < register_upset_count)
      return register_upsets[index].copy;
    if (sscanf(name, "register_upset_bit_%d", &index) == 1 && index >= 0 &&
        index < register_upset_count)
      return register_upsets[index].bit;
  }
  fprintf(stderr, "nd_stim: unknown value '%s'\n", name);
  return -1;
}

int nd_stim_trigger(int64_t crossing) {
  int pattern = 0;
  for (int bit = 3; bit >= 0; bit--) {
    long t = (long)crossing - 4 + (3 - bit);
    if (t >= 0 && t < horizon && triggered[t]) pattern |= 1 << bit;
  }
  if (!pattern) return -1;
  unsigned tag = (unsigned)(trigger_tag++ & 0x1F);
  return (int)make_symbol(CODE_TRIGGER, ((unsigned)pattern << 5) | tag);
}

int64_t nd_stim_next_command(void) {
  return command_head < command_count ? commands[command_head].crossing : -1;
}

int nd_stim_take_command(void) {
  return command_head < command_count ? (int)commands[command_head++].symbol : -1;
}

int nd_stim_symbol(int64_t crossing) {
  int trigger = nd_stim_trigger(crossing);
  if (trigger >= 0) return trigger;
  if (command_head < command_count && commands[command_head].crossing <= crossing)
    return nd_stim_take_command();
  return (int)make_symbol(CODE_SYNC, 0);
}

int nd_stim_lock(int64_t crossing) {
  for (int i = 0; i < lock_count; i++)
    if (crossing >= lock_drops[i].start && crossing < lock_drops[i].end) return 0;
  return 1;
}

int nd_stim_reset(int64_t crossing) {
  for (int i = 0; i < reset_count; i++)
    if (reset_at[i] == crossing) return 1;
  return 0;
}

int nd_stim_phase(int64_t crossing, int what) {
  phase_t *list = what < 4 ? reset_phases : lock_phases;
  int count = what < 4 ? reset_phase_count : lock_phase_count;
  for (int i = 0; i < count; i++) {
    if (list[i].at != crossing) continue;
    switch (what) {
      case 0:
      case 4:
        return list[i].fall;
      case 1:
      case 5:
        return list[i].rise;
      case 2:
        return (int)list[i].first;
      case 6:
        return (int)list[i].fall_effect;
      case 7:
        return (int)list[i].first - 1;
      case 8:
        return list[i].late;
      default:
        return -1;
    }
  }
  return -1;
}

int nd_stim_hold(int64_t crossing) {
  int lanes = 0;
  for (int i = 0; i < hold_count; i++)
    if (crossing >= holds[i].start && crossing < holds[i].end) lanes |= (int)hold_lanes[i];
  return lanes;
}

int nd_stim_changes(int64_t crossing) {
  if (crossing < 0 || crossing >= horizon) {
    current_change_crossing = -1;
    return 0;
  }
  current_change_crossing = (int)crossing;
  return buckets[crossing].count;
}

int nd_stim_change(int index) {
  if (current_change_crossing < 0) return -1;
  bucket_t *bucket = &buckets[current_change_crossing];
  return index < bucket->count ? bucket->item[index] : -1;
}

/* Insertion sort by phase keeps the order of changes within one phase */
static void sort_by_phase(bucket_t *bucket) {
  for (int i = 1; i < bucket->count; i++) {
    int item = bucket->item[i];
    int j = i;
    for (; j > 0 && (bucket->item[j - 1] >> CHANGE_PHASE_SHIFT) > (item >> CHANGE_PHASE_SHIFT); j--)
      bucket->item[j] = bucket->item[j - 1];
    bucket->item[j] = item;
  }
}

int nd_stim_cycle_changes(int64_t crossing) {
  if (crossing < 0 || crossing >= horizon) {
    current_cycle_crossing = -1;
    return 0;
  }
  current_cycle_crossing = (int)crossing;
  sort_by_phase(&cycle_buckets[crossing]);
  return cycle_buckets[crossing].count;
}

int nd_stim_cycle_change(int index) {
  if (current_cycle_crossing < 0) return -1;
  bucket_t *bucket = &cycle_buckets[current_cycle_crossing];
  return index < bucket->count ? bucket->item[index] : -1;
}

void nd_stim_inject(int64_t crossing, int pixel) {
  long start = (long)crossing + 2;
  int tot = cfg.inject_tot;
  total_injections++;
  if (pixel < 0 || pixel >= cfg.rows * cfg.cols || start < busy_until[pixel] ||
      reserved(pixel, start, start + tot)) {
    skipped_injections++;
    return;
  }
  busy_until[pixel] = start + tot + 1;
  add_pulse(pixel, start, tot, 1);
}

void nd_stim_summary(void) {
  printf("nd_stim: %ld pulses (%ld clusters, %ld skipped on busy pixels), %ld trigger crossings, "
         "%d tags used, %d of %d commands sent, %ld injections answered of %ld\n",
         total_pulses, total_clusters, skipped_pulses, total_triggers, trigger_tag, command_head,
         command_count, total_injections - skipped_injections, total_injections);
  if (selected_pixels || total_cycle_changes)
    printf("nd_stim: %d pixels with fine_enable at the start, %ld changes off phase 0\n",
           selected_pixels, total_cycle_changes);
}
