/* Register header, register package and the specification's tables compared */

#include <ctype.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "../../../sw/include/nd_regs.h"

#define SPEC_PATH "doc/interface.rst"
#define MAX_LINES 4096
#define MAX_ROWS 64
#define MAX_COLUMNS 8
#define CELL_SIZE 512

typedef struct {
  char cell[MAX_COLUMNS][CELL_SIZE];
} row_t;

typedef struct {
  const char *name;
  unsigned value;
  int header_only;
  int package_seen;
} entry_t;

static entry_t registers[] = {
    {"CHIP_INFO", ND_REG_CHIP_INFO},
    {"TRIG_LATENCY", ND_REG_TRIG_LATENCY},
    {"TRIG_WINDOW", ND_REG_TRIG_WINDOW},
    {"TRIG_CONTROL", ND_REG_TRIG_CONTROL},
    {"OUTPUT_MODE", ND_REG_OUTPUT_MODE},
    {"STREAM_EVENTS", ND_REG_STREAM_EVENTS},
    {"SERVICE_RATIO", ND_REG_SERVICE_RATIO},
    {"BUILD_TIMEOUT", ND_REG_BUILD_TIMEOUT},
    {"RESYNC_BOUND", ND_REG_RESYNC_BOUND},
    {"COL_ENABLE_0", ND_REG_COL_ENABLE_0},
    {"COL_ENABLE_1", ND_REG_COL_ENABLE_1},
    {"COL_ENABLE_2", ND_REG_COL_ENABLE_2},
    {"COL_ENABLE_3", ND_REG_COL_ENABLE_3},
    {"CAL_CONTROL", ND_REG_CAL_CONTROL},
    {"INJECT_ROW_MASK", ND_REG_INJECT_ROW_MASK},
    {"INJECT_COL_MASK", ND_REG_INJECT_COL_MASK},
    {"PIX_ROW", ND_REG_PIX_ROW},
    {"PIX_PAIR", ND_REG_PIX_PAIR},
    {"PIX_WRITE", ND_REG_PIX_WRITE},
    {"PIX_READ", ND_REG_PIX_READ},
    {"CORE_SELECT", ND_REG_CORE_SELECT},
    {"CORE_READ", ND_REG_CORE_READ},
    {"MON_CONTROL", ND_REG_MON_CONTROL},
    {"STATUS", ND_REG_STATUS},
    {"MERGE_CONTROL", ND_REG_MERGE_CONTROL},
    {"DATA_PACE", ND_REG_DATA_PACE},
    {"MONITOR_BASE", ND_REG_MONITOR_BASE},
    {"MONITOR_32", ND_REG_MONITOR_32},
};

/* Reset values, by register name */
static entry_t resets[] = {
    {"CHIP_INFO", ND_CHIP_REVISION << 8},
    {"TRIG_LATENCY", ND_RESET_TRIG_LATENCY},
    {"TRIG_WINDOW", ND_RESET_TRIG_WINDOW},
    {"OUTPUT_MODE", ND_RESET_OUTPUT_MODE},
    {"STREAM_EVENTS", ND_RESET_STREAM_EVENTS},
    {"SERVICE_RATIO", ND_RESET_SERVICE_RATIO},
    {"BUILD_TIMEOUT", ND_RESET_BUILD_TIMEOUT},
    {"RESYNC_BOUND", ND_RESET_RESYNC_BOUND},
    {"CAL_CONTROL", ND_RESET_CAL_CONTROL},
    {"INJECT_ROW_MASK", ND_RESET_INJECT_MASK},
    {"INJECT_COL_MASK", ND_RESET_INJECT_MASK},
    {"MERGE_CONTROL", ND_RESET_MERGE_CONTROL},
    {"DATA_PACE", ND_RESET_DATA_PACE},
    {"TRIG_CONTROL", ND_RESET_TRIG_CONTROL, 1},
    {"PIX_ROW", ND_RESET_PIX_ROW, 1},
    {"PIX_PAIR", ND_RESET_PIX_PAIR, 1},
    {"CORE_SELECT", ND_RESET_CORE_SELECT, 1},
};

/* Column enable resets, which the package gives by its column count */
static entry_t package_resets[] = {
    {"COL_ENABLE_0", ND_RESET_COL_ENABLE_0},
    {"COL_ENABLE_1", ND_RESET_COL_ENABLE_1},
    {"COL_ENABLE_2", ND_RESET_COL_ENABLE_2},
    {"COL_ENABLE_3", ND_RESET_COL_ENABLE_3},
};

static entry_t monitors[] = {
    {"HITS_OUT", ND_MON_HITS_OUT},
    {"TRIGGERS_RECEIVED", ND_MON_TRIGGERS_RECEIVED},
    {"TRIGGERS_ACCEPTED", ND_MON_TRIGGERS_ACCEPTED},
    {"REJECTED_FULL", ND_MON_REJECTED_FULL},
    {"REJECTED_SETTLING", ND_MON_REJECTED_SETTLING},
    {"HITS_LOST", ND_MON_HITS_LOST},
    {"COLUMN_TIMEOUTS", ND_MON_COLUMN_TIMEOUTS},
    {"COLUMN_RESYNCS", ND_MON_COLUMN_RESYNCS},
    {"BUILDER_STALLS", ND_MON_BUILDER_STALLS},
    {"LANE_STALLS", ND_MON_LANE_STALLS},
    {"BAD_CHECK", ND_MON_BAD_CHECK},
    {"BROKEN_COMMAND", ND_MON_BROKEN_COMMAND},
    {"UNEXPECTED_DATA", ND_MON_UNEXPECTED_DATA},
    {"LOCK_LOSS", ND_MON_LOCK_LOSS},
    {"TMR_CORRECTIONS", ND_MON_TMR_CORRECTIONS},
    {"SELF_TRIGGERS", ND_MON_SELF_TRIGGERS},
    {"IGNORED_TRIGGERS", ND_MON_IGNORED_TRIGGERS},
    {"LATE_DISCARDS", ND_MON_LATE_DISCARDS},
    {"HITS_STORED", ND_MON_HITS_STORED},
    {"READBACK_DROPPED", ND_MON_READBACK_DROPPED},
    {"HITS_DROPPED", ND_MON_HITS_DROPPED},
    {"FORWARDED_0", ND_MON_FORWARDED_0},
    {"FORWARDED_1", ND_MON_FORWARDED_1},
    {"FORWARDED_2", ND_MON_FORWARDED_2},
    {"FORWARD_DISCARDS_0", ND_MON_FORWARD_DISCARDS_0},
    {"FORWARD_DISCARDS_1", ND_MON_FORWARD_DISCARDS_1},
    {"FORWARD_DISCARDS_2", ND_MON_FORWARD_DISCARDS_2},
    {"INPUT_ERRORS_0", ND_MON_INPUT_ERRORS_0},
    {"INPUT_ERRORS_1", ND_MON_INPUT_ERRORS_1},
    {"INPUT_ERRORS_2", ND_MON_INPUT_ERRORS_2},
    {"INPUT_LOCK_LOSS_0", ND_MON_INPUT_LOCK_LOSS_0},
    {"INPUT_LOCK_LOSS_1", ND_MON_INPUT_LOCK_LOSS_1},
    {"INPUT_LOCK_LOSS_2", ND_MON_INPUT_LOCK_LOSS_2},
};

static entry_t sources[] = {
    {"REGISTER", ND_READBACK_REGISTER}, {"PIXEL", ND_READBACK_PIXEL},
    {"STORED", ND_READBACK_STORED},     {"LOST", ND_READBACK_LOST},
    {"DROPPED", ND_READBACK_DROPPED},
};

static entry_t core_counters[] = {
    {"STORED", ND_CORE_STORED},
    {"LOST", ND_CORE_LOST},
    {"DROPPED", ND_CORE_DROPPED},
};

/* Fields as REGISTER.LABEL, label as the specification writes it. The package
   gives no layout for the two marked 1, so they are compared with the
   specification only */
static entry_t fields[] = {
    {"OUTPUT_MODE.raw_map", ND_MODE_RAW_MAP},
    {"OUTPUT_MODE.tot_off", ND_MODE_TOT_OFF},
    {"OUTPUT_MODE.prefix_table", ND_MODE_PREFIX_MASK},
    {"OUTPUT_MODE.bcid_enable", ND_MODE_BCID_ENABLE},
    {"OUTPUT_MODE.l1id_enable", ND_MODE_L1ID_ENABLE},
    {"OUTPUT_MODE.lanes", ND_MODE_LANES_MASK},
    {"OUTPUT_MODE.fine_time", ND_MODE_FINE_TIME},
    {"OUTPUT_MODE.source_field", ND_MODE_SOURCE_FIELD},
    {"MERGE_CONTROL.input 0 enable", ND_MERGE_ENABLE(0)},
    {"MERGE_CONTROL.input 0 lane", ND_MERGE_LANE_MASK(0)},
    {"MERGE_CONTROL.input 1 enable", ND_MERGE_ENABLE(1)},
    {"MERGE_CONTROL.input 1 lane", ND_MERGE_LANE_MASK(1)},
    {"MERGE_CONTROL.input 2 enable", ND_MERGE_ENABLE(2)},
    {"MERGE_CONTROL.input 2 lane", ND_MERGE_LANE_MASK(2)},
    {"DATA_PACE.pace", ND_DATA_PACE_MASK},
    {"STATUS.table entries held", ND_STATUS_ENTRIES_MASK},
    {"STATUS.settling", ND_STATUS_SETTLING},
    {"STATUS.aligned", ND_STATUS_ALIGNED},
    {"STATUS.active lane code", ND_STATUS_LANE_MASK},
    {"STATUS.input lock", ND_STATUS_INPUT_LOCK(0) | ND_STATUS_INPUT_LOCK(1) | ND_STATUS_INPUT_LOCK(2)},
    {"STATUS.forwarding", ND_STATUS_FORWARDING(0) | ND_STATUS_FORWARDING(1) | ND_STATUS_FORWARDING(2)},
    {"TRIG_CONTROL.self_trigger", ND_TRIG_CONTROL_SELF, 1},
    {"CAL_CONTROL.digital width", ND_CAL_WIDTH_MASK},
    {"CAL_CONTROL.step", ND_CAL_STEP},
    {"CAL_CONTROL.fine_phase", ND_CAL_FINE_PHASE_MASK},
    {"PIX_PAIR.all rows", ND_PIX_PAIR_ALL_ROWS, 1},
    {"CORE_SELECT.core column", ND_CORE_SELECT(0x3F, 0)},
    {"CORE_SELECT.core row", ND_CORE_SELECT(0, 0x3F)},
    {"PIXEL.trim", ND_PIX_TRIM_MASK},
    {"PIXEL.mask", ND_PIX_MASK},
    {"PIXEL.inject_enable", ND_PIX_INJECT_ENABLE},
    {"PIXEL.hitor_enable", ND_PIX_HITOR_ENABLE},
    {"PIXEL.fine_enable", ND_PIX_FINE_ENABLE},
    {"READBACK.layout", ND_READBACK_LAYOUT},
    {"READBACK.origin", ND_READBACK_ORIGIN_MASK},
    {"BLOCK.idle", ND_BLOCK_IDLE},
    {"BLOCK.readback", ND_BLOCK_READBACK},
    {"BLOCK.monitor", ND_BLOCK_MONITOR},
    {"BLOCK.cut", ND_BLOCK_CUT},
    {"INPUTS.count", ND_NUM_INPUTS},
};

/* Lane codes of OUTPUT_MODE: lanes 1, 2 and 4 */
static entry_t lane_codes[] = {
    {"1", ND_MODE_LANES_1 >> ND_MODE_LANES_SHIFT},
    {"2", ND_MODE_LANES_2 >> ND_MODE_LANES_SHIFT},
    {"4", ND_MODE_LANES_4 >> ND_MODE_LANES_SHIFT},
};

typedef struct {
  char name[32];
  char direction[8];
  long width_small;
  long width_large;
} port_t;

#define PORT_SIZE_SMALL 16
#define PORT_SIZE_LARGE 384
static port_t ports[32];
static int port_count;

static int errors;
static char *lines[MAX_LINES];
static int line_count;
static char pixel_text[CELL_SIZE];

#define FAIL(...)            \
  do {                       \
    printf("regmap: ");      \
    printf(__VA_ARGS__);     \
    printf("\n");            \
    errors++;                \
  } while (0)

#define COUNT(table) ((int)(sizeof(table) / sizeof((table)[0])))

static void trim(char *text) {
  size_t length = strlen(text);
  while (length > 0 && isspace((unsigned char)text[length - 1])) text[--length] = '\0';
  size_t start = strspn(text, " \t");
  memmove(text, text + start, length - start + 1);
}

static void squeeze(const char *from, char *to, size_t size) {
  size_t out = 0;
  int space = 0;
  for (; *from && out + 1 < size; from++) {
    if (isspace((unsigned char)*from)) {
      space = out > 0;
      continue;
    }
    if (space && out + 2 < size) to[out++] = ' ';
    space = 0;
    to[out++] = *from;
  }
  to[out] = '\0';
}

static int border(const char *line) {
  return line[0] == '=' && strspn(line, "= \n") == strlen(line);
}

/* A simple table whose first two headings are FIRST and SECOND, one row a
   record, continuation lines joined; returns the row count or -1 */
static int read_table(const char *first, const char *second, row_t *rows, int *columns) {
  for (int i = 1; i + 1 < line_count; i++) {
    char a[64] = "", b[64] = "";
    if (!border(lines[i - 1]) || sscanf(lines[i], "%63s %63s", a, b) != 2) continue;
    if (strcmp(a, first) != 0 || strcmp(b, second) != 0 || !border(lines[i + 1])) continue;

    int start[MAX_COLUMNS], count = 0;
    const char *top = lines[i - 1];
    for (int c = 0; top[c] && count < MAX_COLUMNS; c++)
      if (top[c] == '=' && (c == 0 || top[c - 1] == ' ')) start[count++] = c;
    *columns = count;

    int row_count = 0;
    for (int j = i + 2; j < line_count; j++) {
      const char *line = lines[j];
      if (border(line)) return row_count;
      if (line[0] == '\n' || line[0] == '\0') continue;
      int first_blank = 1;
      for (int c = 0; c < start[1 < count ? 1 : 0] && line[c] && line[c] != '\n'; c++)
        if (line[c] != ' ') first_blank = 0;
      if (!first_blank) {
        if (row_count == MAX_ROWS) return -1;
        memset(&rows[row_count++], 0, sizeof(row_t));
      } else if (row_count == 0) {
        return -1;
      }
      row_t *row = &rows[row_count - 1];
      size_t length = strlen(line);
      for (int c = 0; c < count; c++) {
        size_t from = (size_t)start[c];
        size_t to = c + 1 < count ? (size_t)start[c + 1] : length;
        if (from >= length) continue;
        if (to > length) to = length;
        char piece[CELL_SIZE] = "";
        snprintf(piece, sizeof(piece), "%.*s", (int)(to - from), line + from);
        trim(piece);
        if (piece[0] == '\0') continue;
        size_t used = strlen(row->cell[c]);
        snprintf(row->cell[c] + used, CELL_SIZE - used, "%s%s", used ? " " : "", piece);
      }
    }
    return -1;
  }
  return -1;
}

static int read_spec(void) {
  FILE *file = fopen(SPEC_PATH, "r");
  char buffer[1024];
  if (!file) {
    FAIL("cannot open %s", SPEC_PATH);
    return -1;
  }
  while (fgets(buffer, sizeof(buffer), file) && line_count < MAX_LINES)
    lines[line_count++] = strdup(buffer);
  fclose(file);
  return 0;
}

/* Package names: a prefix, then CamelCase, as HEADER_STYLE; a digit after a
   letter also starts a word (MonForwarded0 as FORWARDED_0) */
static void header_style(const char *name, const char *prefix, char *out, size_t size) {
  size_t skip = strlen(prefix), n = 0;
  if (strncmp(name, prefix, skip) != 0) skip = 0;
  for (const char *p = name + skip; *p && n + 2 < size; p++) {
    int word = isupper((unsigned char)*p) ||
               (isdigit((unsigned char)*p) && isalpha((unsigned char)p[-1]));
    if (word && p != name + skip) out[n++] = '_';
    out[n++] = (char)toupper((unsigned char)*p);
  }
  out[n] = '\0';
}

static entry_t *find(entry_t *table, int count, const char *name) {
  for (int i = 0; i < count; i++)
    if (strcmp(table[i].name, name) == 0) return &table[i];
  return NULL;
}

static int package_entry(const char *kind, entry_t *table, int count, const char *name,
                         unsigned value) {
  entry_t *entry = find(table, count, name);
  if (!entry) {
    FAIL("%s %s of the package is not in the header", kind, name);
    return 1;
  }
  entry->package_seen = 1;
  if (entry->value != value) {
    FAIL("%s %s is 0x%x in the package and 0x%x in the header", kind, name, value, entry->value);
    return 1;
  }
  return 0;
}

static void all_seen(const char *kind, entry_t *table, int count) {
  for (int i = 0; i < count; i++)
    if (!table[i].package_seen && !table[i].header_only) FAIL("%s %s of the header is not in the package", kind, table[i].name);
}

/* Bit range of a mask as the specification writes it: [3] or [5:0] */
static void bit_range(unsigned mask, char *out, size_t size) {
  int low = 0, high;
  while (low < 32 && !((mask >> low) & 1)) low++;
  high = low;
  while (high < 31 && ((mask >> (high + 1)) & 1)) high++;
  if (high == low) snprintf(out, size, "[%d]", low);
  else snprintf(out, size, "[%d:%d]", high, low);
}

static long parse_number(const char *text, int *ok) {
  char *end;
  char digits[64];
  size_t n = 0;
  for (const char *p = text; *p && n + 1 < sizeof(digits); p++)
    if (*p != ',') digits[n++] = *p;
  digits[n] = '\0';
  long value = strtol(digits, &end, 0);
  *ok = end != digits && (*end == '\0' || *end == ' ');
  return value;
}

/* Width column of the port table: N, ROWS*COLS, K*ROWS*COLS or A x B */
static long port_width(const char *text, long size, int *ok) {
  long a, b;
  int used = 0;
  *ok = 1;
  if (strcmp(text, "ROWS*COLS") == 0) return size * size;
  if (sscanf(text, "%ld*ROWS*COLS%n", &a, &used) == 1 && used == (int)strlen(text))
    return a * size * size;
  if (sscanf(text, "%ld x %ld%n", &a, &b, &used) == 2 && used == (int)strlen(text)) return a * b;
  return parse_number(text, ok);
}

static void check_registers(void) {
  row_t rows[MAX_ROWS];
  int columns, count = read_table("Addr", "Name", rows, &columns);
  int matched = 0;
  if (count <= 0 || columns != 5) {
    FAIL("register table of the specification not found or not parsed");
    return;
  }
  for (int r = 0; r < count; r++) {
    row_t *row = &rows[r];
    int ok;
    const char *name = row->cell[1];
    if (strncmp(row->cell[0], "0x40+", 5) == 0) {
      name = "MONITOR_BASE";
      char text[CELL_SIZE], low[32], high[32];
      squeeze(row->cell[4], text, sizeof(text));
      snprintf(low, sizeof(low), "0x%X+2k", ND_REG_MONITOR_LOW(0));
      snprintf(high, sizeof(high), "0x%X+2k", ND_REG_MONITOR_HIGH(0));
      if (!strstr(text, low) || !strstr(text, high))
        FAIL("monitor counter addresses in the specification are not %s and %s", low, high);
    }
    entry_t *entry = find(registers, COUNT(registers), name);
    if (!entry) {
      FAIL("register %s of the specification is not in the header", name);
      continue;
    }
    long address = parse_number(strncmp(row->cell[0], "0x40+", 5) == 0 ? "0x40" : row->cell[0], &ok);
    if (!ok) {
      FAIL("register row '%s' of the specification not parsed", row->cell[0]);
      continue;
    }
    matched++;
    if ((unsigned)address != entry->value)
      FAIL("register %s is 0x%lx in the specification and 0x%x in the header", name, address,
           entry->value);

    entry_t *reset = find(resets, COUNT(resets), name);
    if (!reset) reset = find(package_resets, COUNT(package_resets), name);
    if (reset) {
      long value = parse_number(row->cell[3], &ok);
      if (!ok) FAIL("reset of %s in the specification ('%s') not parsed", name, row->cell[3]);
      else if ((unsigned)value != reset->value)
        FAIL("reset of %s is 0x%lx in the specification and 0x%x in the header or package", name,
             value, reset->value);
    }

    for (int f = 0; f < COUNT(fields); f++) {
      size_t length = strlen(name);
      if (strncmp(fields[f].name, name, length) != 0 || fields[f].name[length] != '.') continue;
      char text[CELL_SIZE], range[32], expected[96];
      squeeze(row->cell[4], text, sizeof(text));
      bit_range(fields[f].value, range, sizeof(range));
      snprintf(expected, sizeof(expected), "%s %s", range, fields[f].name + length + 1);
      if (!strstr(text, expected))
        FAIL("field %s is not '%s' in the specification ('%s')", fields[f].name, expected, text);
    }

    if (strcmp(name, "OUTPUT_MODE") == 0) {
      char text[CELL_SIZE], expected[64];
      squeeze(row->cell[4], text, sizeof(text));
      snprintf(expected, sizeof(expected), "%u: %s, %u: %s, %u: %s", lane_codes[0].value,
               lane_codes[0].name, lane_codes[1].value, lane_codes[1].name, lane_codes[2].value,
               lane_codes[2].name);
      if (!strstr(text, expected)) FAIL("lane codes are not '%s' in the specification", expected);
    }

    if (strcmp(name, "CORE_READ") == 0) {
      char text[CELL_SIZE];
      squeeze(row->cell[4], text, sizeof(text));
      for (int c = 0; c < COUNT(core_counters); c++) {
        char expected[64], lower[32];
        size_t n = 0;
        for (; core_counters[c].name[n] && n + 1 < sizeof(lower); n++)
          lower[n] = (char)tolower((unsigned char)core_counters[c].name[n]);
        lower[n] = '\0';
        snprintf(expected, sizeof(expected), "%u %s", core_counters[c].value, lower);
        if (!strstr(text, expected))
          FAIL("core counter '%s' is not in the CORE_READ row of the specification", expected);
      }
    }
  }
  if (matched != COUNT(registers))
    FAIL("%d of %d header registers found in the specification", matched, COUNT(registers));
}

static void check_monitors(void) {
  row_t rows[MAX_ROWS];
  int columns, count = read_table("k", "Name", rows, &columns);
  if (count <= 0) {
    FAIL("monitor counter table of the specification not found or not parsed");
    return;
  }
  if (count != ND_MON_COUNT_MERGE || count != COUNT(monitors))
    FAIL("the specification lists %d monitor counters, the header %d", count, ND_MON_COUNT_MERGE);
  for (int r = 0; r < count; r++) {
    int ok;
    long k = parse_number(rows[r].cell[0], &ok);
    entry_t *entry = find(monitors, COUNT(monitors), rows[r].cell[1]);
    if (!ok) FAIL("monitor row '%s' of the specification not parsed", rows[r].cell[0]);
    else if (!entry) FAIL("monitor counter %s of the specification is not in the header", rows[r].cell[1]);
    else if ((unsigned)k != entry->value)
      FAIL("monitor counter %s is %ld in the specification and %u in the header", entry->name, k,
           entry->value);
  }
}

static void check_sources(void) {
  row_t rows[MAX_ROWS];
  int columns, count = read_table("Source", "Address", rows, &columns);
  if (count <= 0) {
    FAIL("readback source table of the specification not found or not parsed");
    return;
  }
  if (count != COUNT(sources))
    FAIL("the specification lists %d readback sources, the header %d", count, COUNT(sources));
  for (int r = 0; r < count; r++) {
    unsigned index;
    char name[32], upper[32];
    if (sscanf(rows[r].cell[0], "%u %31s", &index, name) != 2) {
      FAIL("readback source row '%s' of the specification not parsed", rows[r].cell[0]);
      continue;
    }
    size_t n = 0;
    for (; name[n]; n++) upper[n] = (char)toupper((unsigned char)name[n]);
    upper[n] = '\0';
    entry_t *entry = find(sources, COUNT(sources), upper);
    if (!entry) FAIL("readback source %s of the specification is not in the header", upper);
    else if (entry->value != index)
      FAIL("readback source %s is %u in the specification and %u in the header", upper, index,
           entry->value);
  }
}

static void check_pixel_byte(void) {
  char text[4096] = "";
  for (int i = 0; i < line_count; i++) {
    if (!strstr(lines[i], "``nd_pixel_config_t``")) continue;
    for (int j = i; j < line_count && j < i + 6 && lines[j][0] != '\n'; j++)
      strncat(text, lines[j], sizeof(text) - strlen(text) - 1);
    break;
  }
  squeeze(text, pixel_text, sizeof(pixel_text));
  if (pixel_text[0] == '\0') {
    FAIL("pixel configuration byte not found in the specification");
    return;
  }
  for (int f = 0; f < COUNT(fields); f++) {
    if (strncmp(fields[f].name, "PIXEL.", 6) != 0) continue;
    char range[32], expected[64];
    bit_range(fields[f].value, range, sizeof(range));
    snprintf(expected, sizeof(expected), "%s %s", fields[f].name + 6, range);
    if (!strstr(pixel_text, expected))
      FAIL("pixel field '%s' is not in the specification ('%s')", expected, pixel_text);
  }
}

static void check_ports(void) {
  row_t rows[MAX_ROWS];
  int columns, count = read_table("Port", "Dir", rows, &columns);
  if (count <= 0) {
    FAIL("port table of the specification not found or not parsed");
    return;
  }
  if (count != port_count)
    FAIL("the specification lists %d ports of nd_top, the testbench %d", count, port_count);
  for (int r = 0; r < count; r++) {
    port_t *port = NULL;
    for (int p = 0; p < port_count; p++)
      if (strcmp(ports[p].name, rows[r].cell[0]) == 0) port = &ports[p];
    if (!port) {
      FAIL("port %s of the specification is not a port of nd_top", rows[r].cell[0]);
      continue;
    }
    int ok_small, ok_large;
    long small = port_width(rows[r].cell[2], PORT_SIZE_SMALL, &ok_small);
    long large = port_width(rows[r].cell[2], PORT_SIZE_LARGE, &ok_large);
    if (!ok_small || !ok_large) FAIL("width '%s' of port %s not parsed", rows[r].cell[2], port->name);
    else if (small != port->width_small || large != port->width_large)
      FAIL("port %s is %s wide in the specification, not %ld bits at %d x %d", port->name,
           rows[r].cell[2], port->width_small, PORT_SIZE_SMALL, PORT_SIZE_SMALL);
    if (strcmp(rows[r].cell[1], port->direction) != 0)
      FAIL("port %s is '%s' in the specification and '%s' in nd_top", port->name, rows[r].cell[1],
           port->direction);
  }
}

#ifdef __cplusplus
extern "C" {
#endif

int regmap_register(const char *name, int value) {
  return package_entry("register", registers, COUNT(registers), name, (unsigned)value);
}

int regmap_reset(const char *name, int value) {
  return package_entry("reset of", resets, COUNT(resets), name, (unsigned)value);
}

int regmap_package_reset(const char *name, int value) {
  entry_t *entry = find(package_resets, COUNT(package_resets), name);
  if (!entry) {
    FAIL("reset of %s is not expected from the package alone", name);
    return 1;
  }
  entry->package_seen = 1;
  if (entry->value != (unsigned)value) {
    FAIL("reset of %s is 0x%x in the header and 0x%x in the package", name, entry->value,
         (unsigned)value);
    return 1;
  }
  return 0;
}

int regmap_field(const char *name, int value) {
  return package_entry("field", fields, COUNT(fields), name, (unsigned)value);
}

int regmap_lane_code(const char *lanes, int value) {
  return package_entry("lane code for", lane_codes, COUNT(lane_codes), lanes, (unsigned)value);
}

/* Enum members of the package, by their SystemVerilog names */
int regmap_enum(const char *kind, const char *name, int value) {
  char converted[64];
  if (strcmp(kind, "monitor") == 0) {
    header_style(name, "Mon", converted, sizeof(converted));
    return package_entry("monitor counter", monitors, COUNT(monitors), converted, (unsigned)value);
  }
  if (strcmp(kind, "source") == 0) {
    header_style(name, "Source", converted, sizeof(converted));
    return package_entry("readback source", sources, COUNT(sources), converted, (unsigned)value);
  }
  if (strcmp(kind, "core") == 0) {
    header_style(name, "Count", converted, sizeof(converted));
    return package_entry("core counter", core_counters, COUNT(core_counters), converted,
                         (unsigned)value);
  }
  FAIL("unknown kind %s", kind);
  return 1;
}

/* A port of nd_top, with its width at two square matrix sizes */
int regmap_port(const char *name, const char *direction, int width_small, int width_large) {
  if (port_count == COUNT(ports)) {
    FAIL("too many ports");
    return 1;
  }
  port_t *port = &ports[port_count++];
  snprintf(port->name, sizeof(port->name), "%s", name);
  snprintf(port->direction, sizeof(port->direction), "%s", direction);
  port->width_small = width_small;
  port->width_large = width_large;
  return 0;
}

/* Every header entry must have a package value, and the specification must agree;
   returns the number of disagreements */
int regmap_finish(int monitor_count, int monitor_count_merge) {
  all_seen("register", registers, COUNT(registers));
  all_seen("reset of", resets, COUNT(resets));
  all_seen("reset of", package_resets, COUNT(package_resets));
  all_seen("field", fields, COUNT(fields));
  all_seen("lane code for", lane_codes, COUNT(lane_codes));
  all_seen("monitor counter", monitors, COUNT(monitors));
  all_seen("readback source", sources, COUNT(sources));
  all_seen("core counter", core_counters, COUNT(core_counters));
  if (monitor_count != ND_MON_COUNT)
    FAIL("the package has %d monitor counters and the header %d", monitor_count, ND_MON_COUNT);
  if (monitor_count_merge != ND_MON_COUNT_MERGE)
    FAIL("the package has %d monitor counters with the inputs' and the header %d",
         monitor_count_merge, ND_MON_COUNT_MERGE);
  /* Every counter's halves within the 7-bit command address */
  for (unsigned k = 0; k < ND_MON_COUNT_MERGE; k++)
    if (ND_REG_MONITOR_HIGH(k) > 0x7Fu || ND_REG_MONITOR_HIGH(k) != ND_REG_MONITOR_LOW(k) + 1u)
      FAIL("monitor counter %u is at 0x%x and 0x%x", k, ND_REG_MONITOR_LOW(k),
           ND_REG_MONITOR_HIGH(k));
  if (read_spec() == 0) {
    check_registers();
    check_monitors();
    check_sources();
    check_pixel_byte();
    check_ports();
  }
  return errors;
}

#ifdef __cplusplus
}
#endif
