/* Shared types of the reference model, decoder and scoreboard */

#ifndef ND_MODEL_PRIV_H
#define ND_MODEL_PRIV_H

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

/* Growable arrays */
#define ND_VEC(type) \
  struct {           \
    type *data;      \
    long size;       \
    long capacity;   \
  }

#define ND_PUSH(vec, value)                                                          \
  do {                                                                               \
    if ((vec).size == (vec).capacity) {                                              \
      (vec).capacity = (vec).capacity ? 2 * (vec).capacity : 16;                     \
      (vec).data = nd_realloc((vec).data, (size_t)(vec).capacity * sizeof(*(vec).data)); \
    }                                                                                \
    (vec).data[(vec).size++] = (value);                                              \
  } while (0)

#define ND_FREE(vec)     \
  do {                   \
    nd_free((vec).data); \
    (vec).data = NULL;   \
    (vec).size = 0;      \
    (vec).capacity = 0;  \
  } while (0)

void *nd_realloc(void *pointer, size_t bytes);
void nd_free(void *pointer);
long long nd_model_held_bytes(void);

/* Format constants */
enum {
  ND_LANES = 4,
  ND_SYNC_DATA = 1,
  ND_SYNC_CONTROL = 2,
  ND_BLOCK_IDLE = 0x1E,
  ND_BLOCK_READBACK = 0x4B,
  ND_BLOCK_MONITOR = 0x2D,
  ND_BLOCK_CUT = 0x55,
  ND_MONITORS = 21,
  ND_MONITORS_ALL = 33,
  ND_INPUTS = 3,
  ND_SOURCES = 4,
  ND_MAX_REPORTS = 20,
  ND_CHIPS = 4
};

/* Stream header fields, in the order they are sent */
typedef struct {
  unsigned lanes;  /* code: 0 one, 1 two, 2 or 3 four */
  unsigned raw_map;
  unsigned tot_off;
  unsigned prefix_table;
  unsigned bcid_enable;
  unsigned l1id_enable;
  unsigned fine_time;  /* from the extended header, 0 without one */
  unsigned source_field;  /* from the extended header of a lane whose layout has it */
} nd_mode_t;

unsigned nd_mode_lane_count(unsigned code);

/* One pixel hit; tot is -1 when the event was sent without ToT. Without fine_time, fine and
   offset are -1. With it, offset is the record's crossing in the trigger's window and fine
   the value sent, -1 when none follows. */
typedef struct {
  int row;
  int col;
  int tot;
  int fine;
  int offset;
} nd_hit_t;

enum { ND_ITEM_EVENT = 1, ND_ITEM_MARKER = 2 };

typedef struct {
  int kind;
  long stream;
  int epoch;
  int source;  /* 0 own, k+1 forwarded from input k */
  nd_mode_t mode;

  /* Event */
  unsigned ext_tag;
  unsigned flags;
  unsigned bcid;
  unsigned l1id;
  ND_VEC(nd_hit_t) hits;
  ND_VEC(int) timeouts;
  long records;
  long address_bits;
  long map_bits;
  long fine_bits;
  long last_crossing;

  /* Marker */
  unsigned first_l1id;
  unsigned count;
} nd_item_t;

typedef ND_VEC(nd_item_t) nd_item_list_t;

typedef struct {
  int lane;
  unsigned type;
  unsigned long long payload;
  long crossing;
  long chosen;  /* take on the same lane at which this frame was chosen, -1 at reset */
  long chosen_crossing;
  int epoch;
} nd_service_t;

typedef struct {
  unsigned long long payload;
  long crossing;
  long take;   /* take number over all lanes */
  int layout;  /* 1: the payload has the source field */
  int cut;     /* a cut frame, in the lists of forwarded payloads */
  long chosen_crossing;  /* take before it on the same lane, -1 at reset */
} nd_lane_word_t;

/* What a lane chose at a take, and the crossing of that take (-1 for its first frame) */
enum { ND_CHOICE_IDLE, ND_CHOICE_OWN, ND_CHOICE_FORWARDED, ND_CHOICE_CUT, ND_CHOICE_SERVICE,
       ND_CHOICE_BAD };

typedef struct {
  long crossing;
  int kind;
} nd_choice_t;

/* A stream of the chip's own in dealing order, for the lane count in force */
typedef struct {
  int epoch;
  unsigned lanes;
  long first_crossing;
  long last_crossing;
  nd_mode_t mode;
} nd_stream_span_t;

/* A forwarded stream as seen on one lane. Its payloads are entries first to first + payloads - 1
   of the source's list on that lane. */
enum { ND_STREAM_OPEN, ND_STREAM_ENDED, ND_STREAM_CUT, ND_STREAM_BAD };

typedef struct {
  int epoch;
  int source;
  int lane;
  unsigned number;
  long first;
  long payloads;
  int status;
  long first_crossing;
  long last_crossing;
  long unwrapped;  /* stream number counted on over the wraps, for the order of one source */
  long first_item;
  long item_count;
  long input_first;  /* data payload of the input it came from, -1 before matching */
} nd_forward_stream_t;

/* An idle frame with the layout bit set */
typedef struct {
  long crossing;
  int epoch;
} nd_layout_idle_t;

/* A lane's layout bit changed in the frame taken in this crossing */
typedef struct {
  long crossing;
  int epoch;
  int lane;
  int layout;
} nd_layout_change_t;

typedef struct {
  /* Descramblers and frame counts, per lane */
  unsigned long long scrambler[ND_LANES];
  long frames[ND_LANES];
  int epoch;

  /* Data payloads of the chip's own waiting to be parsed, per lane */
  ND_VEC(nd_lane_word_t) words[ND_LANES];
  long next_word[ND_LANES];
  unsigned next_stream_number;
  int synchronized;

  /* Layout of each lane from its last idle or service frame, 1 with the source field */
  int layout[ND_LANES];

  /* First frame of each lane after reset, as sync header and plain payload */
  unsigned first_sync[ND_LANES];
  unsigned long long first_payload[ND_LANES];

  /* Forwarded payloads and cut frames per source (index k for source k+1) and lane */
  ND_VEC(nd_lane_word_t) forwarded[ND_INPUTS][ND_LANES];
  long next_forwarded[ND_INPUTS][ND_LANES];
  ND_VEC(nd_forward_stream_t) forward_streams;
  nd_item_list_t forward_items;
  ND_VEC(nd_stream_span_t) spans;
  ND_VEC(nd_layout_idle_t) layout_idles;
  ND_VEC(nd_layout_change_t) layout_changes;

  /* Results */
  nd_item_list_t items;
  ND_VEC(nd_service_t) services;
  long streams;
  long bad_frames;

  /* Every frame of each lane in take order, as crossing * 4, plus 1 for a service frame and 2
     for a data frame of the chip's own */
  ND_VEC(long) lane_frames[ND_LANES];

  /* Every choice of each lane in take order */
  ND_VEC(nd_choice_t) choices[ND_LANES];

  /* Takes numbered over all lanes in the order they happened */
  long takes;
  long last_take[ND_LANES];
  long last_take_crossing[ND_LANES];
} nd_decoder_t;

/* Descrambles one payload, bit 0 first, with a 58-bit state */
unsigned long long nd_descramble(unsigned long long *state, unsigned long long payload);
unsigned long long nd_scramble(unsigned long long *state, unsigned long long payload);

int nd_monitor_index(unsigned long long payload);

void nd_decoder_init(nd_decoder_t *decoder);
void nd_decoder_free(nd_decoder_t *decoder);
void nd_decoder_frame(nd_decoder_t *decoder, int lane, unsigned sync, unsigned long long payload,
                      long crossing);
/* Parse every complete stream; with final set, a cut stream is reported */
void nd_decoder_parse(nd_decoder_t *decoder, int final);
/* Chip reset: parse what came before, then start over */
void nd_decoder_reset(nd_decoder_t *decoder);

/* Tree map codewords of a prefix table, index by pattern 1 (01), 2 (10), 3 (11) */
void nd_prefix_codes(unsigned table, unsigned code[4], unsigned length[4]);

/* Error reports, shared by all parts */
void nd_error(const char *format, ...) __attribute__((format(printf, 1, 2)));
void nd_note(const char *format, ...) __attribute__((format(printf, 1, 2)));
long nd_error_count(void);
/* Chip named in the error reports, -1 for none */
void nd_error_chip(int chip);
void nd_error_clear(void);
void nd_check(void);
long nd_check_count(void);

/* Command symbol check field */
unsigned nd_symbol_crc(unsigned bits12);

/* Model state of one reset epoch */

typedef struct {
  long arrival;    /* crossing it reaches the trigger table */
  long crossing;   /* crossing it names */
  unsigned ext_tag;
  int self;
  int early;       /* self trigger made ahead of a BCR or ECR in its arrival crossing */
  unsigned l1id;
  long bcr;        /* crossing of the BCR before it, or LONG_MIN */
  int latency;
  int window;
  int accepted;
  long item;       /* decoded item that holds it */
  long window_low;
  long window_high;
  long first_expect;
  long expect_count;
} nd_trigger_t;

typedef struct {
  long crossing;
  int pixel;
  int value;
} nd_disc_change_t;

/* A disc change takes effect at a port phase of its crossing. The others take effect at a
   cycle of their crossing's fine window: a force start at the injection's fine phase, a force
   end and a configuration byte at cycle 0. */
typedef struct {
  long crossing;
  int pixel;
  int kind;  /* 0 disc, 1 force start, 2 force end, 3 config */
  int value;
  int phase;
} nd_pixel_event_t;

typedef struct {
  long crossing;
  int column;
  int enable;
} nd_column_change_t;

typedef struct {
  long write;
  long apply_low;
  long apply_high;
  int old_latency;
  int old_window;
  int latency;
  int window;
} nd_settle_t;

typedef struct {
  long crossing;
  unsigned source;
  unsigned address;
  unsigned data;
  unsigned mask;   /* data bits with a known value */
  int dropped;     /* 1 dropped, -1 unknown (cut by a reset) */
  long proof;      /* crossing by which a drop had certainly happened */
  int answered;    /* a readback was matched to it */
  int disabled;    /* matrix read of a disabled column or outside the matrix, dropped at the
                      command */
  unsigned value;  /* data of that readback */
} nd_readback_t;

/* An expected injection holds its crossing f in fire. A seen one holds the port phases at
   which inject_o rose and fell, or -1 where the testbench gave no phase or no fall came. */
typedef struct {
  long crossing;
  int pixel;
  long fire;
  long fall_crossing;
  int rise_phase;
  int fall_phase;
} nd_injection_t;

typedef struct {
  long crossing;
  unsigned sync;
  unsigned long long plain;
} nd_input_frame_t;

typedef struct {
  int pixel;
  long crossing;
  int tot;
  int uncertain;
  int region;
  int fine;        /* window cycle of the last rise, -1 for none */
  int fine_known;  /* 0 where the crossings themselves are not defined */
} nd_edge_t;

enum { ND_GROUP_STORED = 1, ND_GROUP_LOST = 2, ND_GROUP_UNKNOWN = 3 };

typedef struct {
  int region;
  long crossing;
  long first_edge;
  int edge_count;
  int status;
  int forced;      /* decided by the slot rule, not by the output */
  long min_end;
  long max_end;
  long first_select;
  int select_count;
  /* Groups of one pixel of which an event shows how many were stored but not which: the first
     group of the tie, -1 for none, and on that group their count, how many were stored and the
     crossing of the last */
  long tie;
  int tie_size;
  int tie_stored;
  long tie_last;
} nd_group_t;

typedef struct {
  long trigger;
  long edge;
  int optional;
} nd_expect_t;

typedef struct {
  int rows;
  int cols;
  unsigned chip_id;
  int index;
  long start;
  long release;
  long aligned_from;
  long end;

  /* Registers and command decoder */
  unsigned registers[128];
  unsigned char *config;
  int command_code;
  unsigned command_data[3];
  int command_symbols;
  int command_length;
  unsigned row_mask;
  unsigned col_mask;
  int cal_pending;
  long cal_fire;
  int cal_digital;
  long bcr;
  unsigned l1id;
  long lock_done;
  int lock_level;
  long unaligned_from;
  int monitor_cleared;
  long monitor_clear;  /* crossing of the first clear, LONG_MAX without one */
  long disabled_reads; /* matrix reads of disabled columns or outside the matrix so far */
  long matrix_reads;   /* pixel and core counter reads so far */
  long enable_writes;  /* COL_ENABLE writes so far */
  long settle_check_until;
  long bound_off_from;  /* RESYNC_BOUND at 65535 from this crossing on, LONG_MAX while on */

  /* Inputs and derived lists */
  ND_VEC(nd_pixel_event_t) pixel_events;
  ND_VEC(nd_column_change_t) column_changes;
  ND_VEC(nd_trigger_t) triggers;
  ND_VEC(long) ecr;
  ND_VEC(long) bcrs;
  ND_VEC(nd_settle_t) settles;
  ND_VEC(long) self_mode_changes;
  ND_VEC(long) drain_bounds;  /* crossing of the self trigger that ends each switch-off drain */
  ND_VEC(nd_readback_t) reads;
  ND_VEC(nd_injection_t) injections_expected;
  ND_VEC(nd_injection_t) injections_seen;
  ND_VEC(long) unaligned;  /* pairs: from, to */
  ND_VEC(long) upsets;  /* pairs: crossing, core column of a forced token loss */
  ND_VEC(long) counted[ND_MONITORS_ALL];
  ND_VEC(nd_edge_t) edges;
  ND_VEC(nd_group_t) groups;
  ND_VEC(long) selects;
  ND_VEC(int) select_seen;  /* per select: 1 seen in the event, 0 absent, 2 either */
  ND_VEC(nd_expect_t) expects;
  long symbols_taken;

  /* Word crossing of the last pixel write of each pixel and the byte before it, for trim_o
     and injections */
  long *config_written;
  unsigned char *config_before;
  ND_VEC(long) mode_writes;  /* triples: crossing, OUTPUT_MODE, STREAM_EVENTS after it */
  ND_VEC(long) ratio_writes;  /* pairs: crossing, SERVICE_RATIO after it */
  ND_VEC(long) monitor_clears;

  /* Merging: MERGE_CONTROL and DATA_PACE writes as pairs of crossing and value, the frames
     each input received, descrambled, and its lock changes as pairs of crossing and level */
  ND_VEC(long) merge_writes;
  ND_VEC(long) pace_writes;
  ND_VEC(nd_input_frame_t) inputs[ND_INPUTS];
  ND_VEC(long) input_locks[ND_INPUTS];
} nd_epoch_t;

/* Scoreboard over one finished epoch, with the decoder's items of it */
void nd_scoreboard_epoch(nd_epoch_t *epoch, nd_decoder_t *decoder, int cut_by_reset);
void nd_scoreboard_stats(FILE *out);

/* Model steps used by the scoreboard */
void nd_model_edges(nd_epoch_t *epoch);
void nd_model_self_triggers(nd_epoch_t *epoch);
long nd_model_edge_cycle(long crossing);
long nd_model_crossing_start(long crossing);
long nd_model_crossing_of_cycle(long cycle);
void nd_model_groups(nd_epoch_t *epoch, nd_decoder_t *decoder);
int nd_model_params_at(const nd_epoch_t *epoch, long crossing, int *latency, int *window);

/* First write from a crossing on that disables or enables a column, LONG_MAX without one */
long nd_model_column_change_after(const nd_epoch_t *epoch, int column, long from, int *enable);

/* Scenario expectations set through nd_model_option */
typedef struct {
  int no_timeouts;
  long counter_floor[ND_MONITORS_ALL];
  int forward_all;
  int lane_arrivals;
  int input_chip[ND_INPUTS];  /* chip whose lane 0 feeds each input, -1 for none */
  long status_held_floor;
  long overtake_floor;
  int exact_counters;
  int drop_balance;
  int settled_drops;
  int free_service_positions;
} nd_options_t;

/* Options of the chip being worked on */
extern nd_options_t *nd_options;
void nd_scoreboard_final(void);

/* Scoreboard figures of one chip over its whole run */
typedef struct nd_stats nd_stats_t;
nd_stats_t *nd_scoreboard_new(void);
void nd_scoreboard_delete(nd_stats_t *stats);
void nd_scoreboard_select(nd_stats_t *stats);

/* One chip: the model's inputs across resets, its current epoch and its decoder */
typedef struct {
  int index;
  int initialized;
  nd_epoch_t epoch;
  nd_decoder_t decoder;
  ND_VEC(long) lock_changes;  /* pairs: crossing, level */
  ND_VEC(long) lock_actual;   /* crossing in which each change was made */
  long lock_next;
  ND_VEC(long) late_strobes;  /* pairs: crossing of a late strobe, its delay in cycles */
  unsigned char *disc_level;  /* disc_i of every pixel, across resets */
  int lock_level;
  unsigned monitor_holding[ND_MONITORS_ALL];
  long latest_crossing;
  ND_VEC(long) hitor_intervals;  /* used for self triggers */
  int input_lock[ND_INPUTS];
  unsigned long long input_scrambler[ND_INPUTS];

  /* With lane_arrivals, the frames of each lane taken and not yet seen arriving, as pairs of
     sync header and payload */
  ND_VEC(unsigned long long) in_flight[ND_LANES];
  long in_flight_head[ND_LANES];
  long arrivals;
  nd_options_t options;
  nd_stats_t *stats;
} nd_model_t;

/* Crossings after a timed-out event in which its column may still be resynced by the owed
   bound, 0 when the bound was off before the first timeout */
long nd_resync_reach(const nd_epoch_t *epoch, const nd_decoder_t *decoder);

/* Hits missing from their events against LATE_DISCARDS and HITS_DROPPED */
void nd_check_drop_balance(const nd_epoch_t *epoch, const nd_decoder_t *decoder, int cut_by_reset);

#endif
