/*
 * Module scenarios for the module testbench.
 *
 * A module scenario holds the chip scenarios of the primary and of the three
 * secondaries, each under its own heading, with the lines before the first
 * heading given to all four:
 *
 *   [primary]             chip 0, whose triggers, lock and holds are the host's
 *   [input K]             chip K+1, the secondary on input K (0 to 2)
 *
 * Each chip's lines go to a stimulus generator of its own, in the format of the
 * chip scenarios, and its configuration, timed commands and resets are sent to
 * its chip ID on the one command line, merged in the order they fall due.
 * Every section counts crossings from the start of traffic, which is the
 * primary's, so a hit or command at crossing X of any section falls in the
 * same crossing of the run. A secondary's section must draw no triggers.
 *
 * Keys of the links and lanes, read here and not passed to the generators:
 *   link_delay = CYCLES    cycles from the pull of a secondary's lane 0 to the
 *                          frame at the primary's input (default 40)
 *   header_error = X [SYNC [data]]
 *                          the first frame delivered from crossing X on gets sync
 *                          header SYNC, 0 or 3 (default 0). With "data" it is the
 *                          first data frame right after another one, which is
 *                          inside a stream (list)
 *   bad_type = X           the first control frame delivered from crossing X on
 *                          gets an unknown block type (list)
 *   lock_loss = X Y        the input's lock is low from crossing X to Y (list)
 *   open_lanes = MASK      lanes of the chip that go nowhere in a module, where a
 *                          readback frame is an error (default 0xE for a
 *                          secondary, 0 for the primary)
 *   lane_delay = L CYCLES  the primary's lane L reaches the receiver this many
 *                          cycles after it is taken (primary only, list)
 *   counter_floor = K MIN  the chip's last monitor frame of counter K (0 to 32)
 *                          shows at least MIN (list)
 *   forward_all = 1        every data payload that an enabled input receives in a
 *                          stream it may forward must be forwarded (primary only)
 */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define CHIPS 4
#define INPUTS (CHIPS - 1)
#define LANES 4
#define MAX_LINE 512
#define MAX_EVENTS 64
#define COUNTERS 33
#define SCRAMBLER_MASK ((1ULL << 58) - 1)
#define SYNC_CONTROL 2u
#define SYNC_DATA 1
#define DATA_ONLY 0x100
#define SOURCE_SHIFT 61
#define SOURCE_MASK (3ULL << SOURCE_SHIFT)
#define QUEUE_DEPTH 4096
#define MATCH_WINDOW 512
/* A match further back is a payload that repeats, such as padding, not a forwarded one */
#define MATCH_CYCLES 4096
#define DELAY_SAMPLES 200000

/* The generators of the four chips, built from one source under four names */
#define GENERATOR_DECLARATIONS(chip)                                              \
  int nd_stim##chip##_open(const char *path, int rows, int cols, int run_seed);   \
  int nd_stim##chip##_value(const char *name);                                    \
  int nd_stim##chip##_symbol(int64_t crossing);                                   \
  int nd_stim##chip##_trigger(int64_t crossing);                                  \
  int64_t nd_stim##chip##_next_command(void);                                     \
  int nd_stim##chip##_take_command(void);                                         \
  int nd_stim##chip##_lock(int64_t crossing);                                     \
  int nd_stim##chip##_reset(int64_t crossing);                                    \
  int nd_stim##chip##_hold(int64_t crossing);                                     \
  int nd_stim##chip##_changes(int64_t crossing);                                  \
  int nd_stim##chip##_change(int index);                                          \
  int nd_stim##chip##_cycle_changes(int64_t crossing);                            \
  int nd_stim##chip##_cycle_change(int index);                                    \
  void nd_stim##chip##_inject(int64_t crossing, int pixel);                       \
  void nd_stim##chip##_summary(void);

GENERATOR_DECLARATIONS(0)
GENERATOR_DECLARATIONS(1)
GENERATOR_DECLARATIONS(2)
GENERATOR_DECLARATIONS(3)

typedef struct {
  int (*open)(const char *, int, int, int);
  int (*value)(const char *);
  int (*symbol)(int64_t);
  int (*trigger)(int64_t);
  int64_t (*next_command)(void);
  int (*take_command)(void);
  int (*lock)(int64_t);
  int (*reset)(int64_t);
  int (*hold)(int64_t);
  int (*changes)(int64_t);
  int (*change)(int);
  int (*cycle_changes)(int64_t);
  int (*cycle_change)(int);
  void (*inject)(int64_t, int);
  void (*summary)(void);
} generator_t;

#define GENERATOR(chip)                                                                   \
  {nd_stim##chip##_open,          nd_stim##chip##_value,         nd_stim##chip##_symbol,  \
   nd_stim##chip##_trigger,                                                               \
   nd_stim##chip##_next_command,  nd_stim##chip##_take_command,  nd_stim##chip##_lock,    \
   nd_stim##chip##_reset,         nd_stim##chip##_hold,          nd_stim##chip##_changes, \
   nd_stim##chip##_change,        nd_stim##chip##_cycle_changes, nd_stim##chip##_cycle_change, \
   nd_stim##chip##_inject,        nd_stim##chip##_summary}

static const generator_t generator[CHIPS] = {GENERATOR(0), GENERATOR(1), GENERATOR(2),
                                             GENERATOR(3)};

typedef struct {
  long crossing;
  int value;
} event_t;

typedef struct {
  long start;
  long end;
} span_t;

typedef struct {
  unsigned long long body[QUEUE_DEPTH];
  long cycle[QUEUE_DEPTH];
  int head;
  int count;
} payload_queue_t;

static struct {
  long offset[CHIPS]; /* run crossing of a generator's crossing 0 */
  long traffic_start;
  long end_crossing;
  int open_lanes[CHIPS];
  int lane_delay[LANES];
  int forward_all;
  long counter_floor[CHIPS][COUNTERS];
  int link_delay[INPUTS];
  event_t header_errors[INPUTS][MAX_EVENTS];
  int header_error_count[INPUTS];
  long bad_types[INPUTS][MAX_EVENTS];
  int bad_type_count[INPUTS];
  span_t lock_losses[INPUTS][MAX_EVENTS];
  int lock_loss_count[INPUTS];
  long secondary_triggers;
  unsigned long long lane_state[CHIPS][LANES];
  payload_queue_t sent[CHIPS];
  long delays[CHIPS][DELAY_SAMPLES];
  int delay_count[CHIPS];
} module;

static char *trim(char *text) {
  while (*text == ' ' || *text == '\t') text++;
  char *end = text + strlen(text);
  while (end > text && (end[-1] == ' ' || end[-1] == '\t' || end[-1] == '\n' || end[-1] == '\r'))
    *--end = '\0';
  return text;
}

/* A key of the links and lanes, or 1 for a line that goes to the generator */
static int module_key(int chip, const char *key, const char *value, const char *path, int line) {
  int input = chip - 1;
  long first, second;
  int sync;

  if (strcmp(key, "open_lanes") == 0) {
    module.open_lanes[chip] = (int)strtol(value, NULL, 0) & 0xF;
    return 0;
  }
  if (strcmp(key, "counter_floor") == 0) {
    int counter;
    if (sscanf(value, "%d %ld", &counter, &first) != 2 || counter < 0 || counter >= COUNTERS)
      goto bad;
    module.counter_floor[chip][counter] = first;
    return 0;
  }
  if (strcmp(key, "forward_all") == 0) {
    if (chip != 0) goto bad;
    module.forward_all = (int)strtol(value, NULL, 0);
    return 0;
  }
  if (strcmp(key, "lane_delay") == 0) {
    if (chip != 0 || sscanf(value, "%ld %ld", &first, &second) != 2 || first < 0 ||
        first >= LANES || second < 0)
      goto bad;
    module.lane_delay[first] = (int)second;
    return 0;
  }
  if (strcmp(key, "link_delay") != 0 && strcmp(key, "header_error") != 0 &&
      strcmp(key, "bad_type") != 0 && strcmp(key, "lock_loss") != 0)
    return 1;
  if (input < 0) goto bad;

  if (strcmp(key, "link_delay") == 0) {
    module.link_delay[input] = (int)strtol(value, NULL, 0);
    if (module.link_delay[input] < 1) goto bad;
  } else if (strcmp(key, "header_error") == 0) {
    char kind[8] = "";
    sync = 0;
    if (sscanf(value, "%ld %d %7s", &first, &sync, kind) < 1 || (sync != 0 && sync != 3) ||
        (kind[0] && strcmp(kind, "data") != 0) || module.header_error_count[input] == MAX_EVENTS)
      goto bad;
    event_t event = {first, sync | (kind[0] ? DATA_ONLY : 0)};
    module.header_errors[input][module.header_error_count[input]++] = event;
  } else if (strcmp(key, "bad_type") == 0) {
    if (sscanf(value, "%ld", &first) != 1 || module.bad_type_count[input] == MAX_EVENTS) goto bad;
    module.bad_types[input][module.bad_type_count[input]++] = first;
  } else {
    if (sscanf(value, "%ld %ld", &first, &second) != 2 || second <= first ||
        module.lock_loss_count[input] == MAX_EVENTS)
      goto bad;
    span_t span = {first, second};
    module.lock_losses[input][module.lock_loss_count[input]++] = span;
  }
  return 0;
bad:
  fprintf(stderr, "%s:%d: bad value '%s' for '%s'\n", path, line, value, key);
  return -1;
}

/* Splits the module scenario into one chip scenario a chip in the run folder */
static int split(const char *path, const char *run_dir, char chip_path[CHIPS][MAX_LINE]) {
  FILE *in = fopen(path, "r");
  FILE *out[CHIPS];
  char line[MAX_LINE];
  char copy[MAX_LINE];
  int number = 0;
  int section = -1;
  int status = 0;

  if (!in) {
    fprintf(stderr, "tb_module: cannot open scenario '%s'\n", path);
    return -1;
  }
  for (int chip = 0; chip < CHIPS; chip++) {
    snprintf(chip_path[chip], MAX_LINE, "%s/chip%d.cfg", run_dir, chip);
    out[chip] = fopen(chip_path[chip], "w");
    if (!out[chip]) {
      fprintf(stderr, "tb_module: cannot write '%s'\n", chip_path[chip]);
      fclose(in);
      return -1;
    }
    fprintf(out[chip], "# Chip %d of module scenario %s\n", chip, path);
  }

  while (fgets(line, sizeof(line), in)) {
    number++;
    snprintf(copy, sizeof(copy), "%s", line);
    char *hash = strchr(copy, '#');
    if (hash) *hash = '\0';
    char *text = trim(copy);
    if (!*text) continue;

    /* Headings */
    if (text[0] == '[') {
      int input;
      if (strcmp(text, "[primary]") == 0) {
        section = 0;
      } else if (sscanf(text, "[input %d]", &input) == 1 && input >= 0 && input < INPUTS) {
        section = input + 1;
      } else {
        fprintf(stderr, "%s:%d: unknown heading '%s'\n", path, number, text);
        status = -1;
      }
      continue;
    }

    char *equal = strchr(text, '=');
    if (equal) {
      *equal = '\0';
      char *key = trim(text);
      char *value = trim(equal + 1);
      int kept = section < 0 ? 1 : module_key(section, key, value, path, number);
      if (kept < 0) status = -1;
      if (kept <= 0) continue;
    }
    for (int chip = 0; chip < CHIPS; chip++)
      if (section < 0 || section == chip) fputs(line, out[chip]);
  }
  fclose(in);
  for (int chip = 0; chip < CHIPS; chip++) fclose(out[chip]);
  return status;
}

int tb_module_open(const char *path, int rows, int cols, int run_seed, const char *run_dir) {
  char chip_path[CHIPS][MAX_LINE];
  long chip_start[CHIPS];

  memset(&module, 0, sizeof(module));
  for (int chip = 1; chip < CHIPS; chip++) {
    module.open_lanes[chip] = 0xE;
    module.link_delay[chip - 1] = 40;
  }
  if (split(path, run_dir, chip_path)) return -1;

  /* Each chip draws from a generator seed of its own */
  for (int chip = 0; chip < CHIPS; chip++) {
    if (generator[chip].open(chip_path[chip], rows, cols, run_seed + 7919 * chip)) return -1;
    chip_start[chip] = generator[chip].value("traffic_start");
  }
  module.traffic_start = chip_start[0];
  for (int chip = 0; chip < CHIPS; chip++) {
    long end;
    module.offset[chip] = chip_start[0] - chip_start[chip];
    end = generator[chip].value("end_crossing") + module.offset[chip];
    if (end > module.end_crossing) module.end_crossing = end;
  }
  printf("tb_module: traffic from crossing %ld, end %ld, chip IDs %d %d %d %d\n",
         module.traffic_start, module.end_crossing, generator[0].value("chip_id"),
         generator[1].value("chip_id"), generator[2].value("chip_id"),
         generator[3].value("chip_id"));
  for (int input = 0; input < INPUTS; input++)
    printf("tb_module: input %d link delay %d cycles, %d header errors, %d bad types, %d lock "
           "losses\n",
           input, module.link_delay[input], module.header_error_count[input],
           module.bad_type_count[input], module.lock_loss_count[input]);
  for (int chip = 0; chip < CHIPS; chip++)
    for (int lane = 0; lane < LANES; lane++) module.lane_state[chip][lane] = SCRAMBLER_MASK;
  return 0;
}

/* Generators, in run crossings */
static int valid_chip(int chip) { return chip >= 0 && chip < CHIPS; }

int tb_chip_value(int chip, const char *name) {
  if (!valid_chip(chip)) return -1;
  if (strcmp(name, "end_crossing") == 0) return (int)module.end_crossing;
  if (strcmp(name, "traffic_start") == 0) return (int)module.traffic_start;
  if (strcmp(name, "open_lanes") == 0) return module.open_lanes[chip];
  if (strcmp(name, "forward_all") == 0) return module.forward_all;
  {
    int counter;
    if (sscanf(name, "counter_floor_%d", &counter) == 1 && counter >= 0 && counter < COUNTERS)
      return (int)module.counter_floor[chip][counter];
  }
  return generator[chip].value(name);
}

int tb_chip_changes(int chip, int64_t crossing) {
  return generator[chip].changes(crossing - module.offset[chip]);
}

int tb_chip_change(int chip, int index) { return generator[chip].change(index); }

int tb_chip_cycle_changes(int chip, int64_t crossing) {
  return generator[chip].cycle_changes(crossing - module.offset[chip]);
}

int tb_chip_cycle_change(int chip, int index) { return generator[chip].cycle_change(index); }

void tb_chip_inject(int chip, int64_t crossing, int pixel) {
  generator[chip].inject(crossing - module.offset[chip], pixel);
}

int tb_chip_reset(int chip, int64_t crossing) {
  return generator[chip].reset(crossing - module.offset[chip]);
}

/* The command line: the primary's triggers, then the oldest command due of any chip */
int tb_host_symbol(int64_t crossing) {
  int trigger = generator[0].trigger(crossing);
  int next = -1;
  long next_due = 0;

  for (int chip = 1; chip < CHIPS; chip++)
    if (generator[chip].trigger(crossing - module.offset[chip]) >= 0) module.secondary_triggers++;
  if (trigger >= 0) return trigger;
  for (int chip = 0; chip < CHIPS; chip++) {
    int64_t due = generator[chip].next_command();
    if (due < 0) continue;
    due += module.offset[chip];
    if (due <= crossing && (next < 0 || due < next_due)) {
      next = chip;
      next_due = (long)due;
    }
  }
  if (next >= 0) return generator[next].take_command();

  /* Nothing is due, so the primary's generator gives a sync symbol */
  return generator[0].symbol(crossing);
}

int tb_host_lock(int64_t crossing) { return generator[0].lock(crossing); }

int tb_host_hold(int64_t crossing) { return generator[0].hold(crossing); }

/* Commands never sent and triggers drawn by a secondary's section, both scenario errors */
int tb_host_faults(void) {
  int faults = 0;
  for (int chip = 0; chip < CHIPS; chip++) {
    if (generator[chip].next_command() < 0) continue;
    fprintf(stderr, "tb_module: chip %d still has commands queued at the end of the run\n", chip);
    faults++;
  }
  if (module.secondary_triggers > 0) {
    fprintf(stderr, "tb_module: a secondary's section drew %ld trigger symbols\n",
            module.secondary_triggers);
    faults++;
  }
  return faults;
}

void tb_module_summary(void) {
  for (int chip = 0; chip < CHIPS; chip++) {
    printf("tb_module: chip %d: ", chip);
    fflush(stdout);
    generator[chip].summary();
  }
  fflush(stdout);
}

/* Links */
int tb_link_delay(int input) { return module.link_delay[input]; }

int tb_lane_delay(int lane) { return module.lane_delay[lane]; }

/* The model compares an input's frames with its secondary's lane 0 unless the
   link corrupts or drops some of them */
int tb_link_checked(int input) {
  return module.header_error_count[input] == 0 && module.bad_type_count[input] == 0 &&
         module.lock_loss_count[input] == 0;
}

/* Header error due from this crossing for a frame with this sync header, after a
   frame with that one: -1 for none, else the sync header to send instead */
int tb_link_header_error(int input, int64_t crossing, int sync, int sync_before) {
  for (int i = 0; i < module.header_error_count[input]; i++) {
    event_t *event = &module.header_errors[input][i];
    if (event->crossing < 0 || module.traffic_start + event->crossing > crossing) continue;
    if ((event->value & DATA_ONLY) && (sync != SYNC_DATA || sync_before != SYNC_DATA)) continue;
    event->crossing = -1;
    return event->value & 3;
  }
  return -1;
}

/* A bad block type is due from this crossing. The caller takes it on the next
   control frame and calls tb_link_bad_type_done */
int tb_link_bad_type(int input, int64_t crossing) {
  for (int i = 0; i < module.bad_type_count[input]; i++)
    if (module.bad_types[input][i] >= 0 &&
        module.traffic_start + module.bad_types[input][i] <= crossing)
      return 1;
  return 0;
}

void tb_link_bad_type_done(int input) {
  long oldest = -1;
  int which = -1;
  for (int i = 0; i < module.bad_type_count[input]; i++)
    if (module.bad_types[input][i] >= 0 && (which < 0 || module.bad_types[input][i] < oldest)) {
      oldest = module.bad_types[input][i];
      which = i;
    }
  if (which >= 0) module.bad_types[input][which] = -1;
}

int tb_link_lock(int input, int64_t crossing) {
  for (int i = 0; i < module.lock_loss_count[input]; i++) {
    span_t *span = &module.lock_losses[input][i];
    if (crossing >= module.traffic_start + span->start && crossing < module.traffic_start + span->end)
      return 0;
  }
  return 1;
}

/* Forwarding delay of a secondary's data payloads, from their take at its lane 0
   to their take on a lane of the primary, matched by payload without the source
   bits. It is measured for information only. */
static void note_forwarding(int chip, int lane, unsigned long long plain, long cycle) {
  payload_queue_t *queue;
  int source = (int)((plain >> SOURCE_SHIFT) & 3u);
  unsigned long long body = plain & ~SOURCE_MASK;

  if (chip > 0) {
    if (lane != 0) return;
    queue = &module.sent[chip];
    if (queue->count == QUEUE_DEPTH) {
      queue->head = (queue->head + 1) % QUEUE_DEPTH;
      queue->count--;
    }
    queue->body[(queue->head + queue->count) % QUEUE_DEPTH] = body;
    queue->cycle[(queue->head + queue->count) % QUEUE_DEPTH] = cycle;
    queue->count++;
    return;
  }
  if (source == 0) return;
  queue = &module.sent[source];
  for (int i = 0; i < queue->count && i < MATCH_WINDOW; i++) {
    int slot = (queue->head + i) % QUEUE_DEPTH;
    if (cycle - queue->cycle[slot] > MATCH_CYCLES) continue;
    if (queue->body[slot] != body) continue;
    if (module.delay_count[source] < DELAY_SAMPLES)
      module.delays[source][module.delay_count[source]++] = cycle - queue->cycle[slot];
    queue->head = (slot + 1) % QUEUE_DEPTH;
    queue->count -= i + 1;
    return;
  }
}

/* Block type of a frame taken from a chip's lane, -1 for a data frame and -2 for
   a bad sync header. Each lane is descrambled here on its own, so the check of
   open lanes does not rest on the model. */
int tb_lane_block_type(int chip, int lane, int sync, uint64_t payload, int64_t cycle) {
  unsigned long long state = module.lane_state[chip][lane];
  unsigned long long plain = 0;
  for (int i = 0; i < 64; i++) {
    unsigned long long line = (payload >> i) & 1;
    plain |= ((line ^ (state >> 38) ^ (state >> 57)) & 1) << i;
    state = ((state << 1) | line) & SCRAMBLER_MASK;
  }
  module.lane_state[chip][lane] = state;
  if (sync == 1) {
    note_forwarding(chip, lane, plain, (long)cycle);
    return -1;
  }
  if (sync != SYNC_CONTROL) return -2;
  return (int)(plain >> 56);
}

static int compare_long(const void *a, const void *b) {
  long x = *(const long *)a, y = *(const long *)b;
  return x < y ? -1 : x > y;
}

void tb_forwarding_report(void) {
  for (int source = 1; source < CHIPS; source++) {
    int count = module.delay_count[source];
    long *delays = module.delays[source];
    if (count == 0) {
      printf("tb_module: source %d: no forwarded payload matched\n", source);
      continue;
    }
    qsort(delays, (size_t)count, sizeof(long), compare_long);
    printf("tb_module: source %d: %d forwarded payloads, delay from the secondary's lane 0 to the "
           "primary's lane median %ld, 99 %% %ld, max %ld cycles\n",
           source, count, delays[count / 2], delays[(count * 99) / 100], delays[count - 1]);
  }
  fflush(stdout);
}

/* A lane's descrambler starts again when its chip leaves reset */
void tb_lane_restart(int chip) {
  for (int lane = 0; lane < LANES; lane++) module.lane_state[chip][lane] = SCRAMBLER_MASK;
}
