/* Scoreboard: decoded items against the model's triggers, hits and registers */

#include <limits.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "nd_model_priv.h"

enum { TABLE_ENTRIES = 32, SETTLE_CROSSINGS = 1024, MARKER_SATURATED = 65535 };

/* A resync is applied at most this many crossings after its bound ran out */
enum { RESYNC_APPLY_MARGIN = 32, DECIDE_DELAY = 7, COLUMN_REACH = 16, REG_RESYNC_BOUND = 0x08 };

/* Expected hit kinds: required, possibly lost (with its ToT when seen), optional, lost in a full
   region, or taken after its column was disabled */
enum { HIT_REQUIRED, HIT_MAY_BE_LOST, HIT_OPTIONAL, HIT_FULL_REGION, HIT_COLUMN_OFF };
enum {
  MONITOR_BASE = 0x40,
  MON_TRIGGERS_RECEIVED = 1,
  MON_TRIGGERS_ACCEPTED = 2,
  MON_REJECTED_FULL = 3,
  MON_REJECTED_SETTLING = 4,
  MON_SELF_TRIGGERS = 15,
  MON_HITS_LOST = 5,
  MON_COLUMN_TIMEOUTS = 6,
  MON_COLUMN_RESYNCS = 7,
  MON_LATE_DISCARDS = 17,
  MON_HITS_STORED = 18,
  MON_READBACK_DROPPED = 19,
  MON_HITS_DROPPED = 20
};

/* Crossings from a read command to the moment its counter value is taken, at most */
enum { COUNTER_READ_REACH = 4 };

/* Crossings from a register read command to its entry in the readback queue, at most */
enum { REGISTER_READ_REACH = 64 };

/* Entries of a core's readback store, and crossings from a read command to the count of its
   drop there, at most */
enum { CORE_READBACK_STORE = 4, CORE_DROP_REACH = COUNTER_READ_REACH + 2 };

/* Readback classes: register reads, then one per core (core column * 64 + core row) */
enum { READ_CLASSES = 1 + 64 * 64 };

/* Crossings around a counter read in which a leading edge may or may not be counted */
enum { COUNT_MARGIN = 64 };

/* Crossings before a reset by which every earlier read must have come back */
enum { CUT_READ_AGE = 400 };

/* Figures over the whole run */
struct nd_stats {
  long hits_offered;
  long hits_stored;
  long hits_lost;
  long hits_unknown;
  long events;
  long markers;
  long rejected;
  long tree_records;
  long tree_bits;
  long records;
  long address_bits;
  long timeouts;
  ND_VEC(long) latency;
  long monitor[ND_MONITORS_ALL];
  int monitor_seen[ND_MONITORS_ALL];
  long readbacks;
  long hit_counter_reads;
  long core_counter_reads;
  long register_overtakes;
  long core_overtakes;
  long column_counter_reads;
  long expected_kind[HIT_COLUMN_OFF + 1];
  long core_reads;
  long core_reads_exact;
  long core_read_low;
  long core_read_span;
  long drop_checks;
  long drop_checks_exact;
  long drop_core_reads;
  long drop_core_reads_exact;
  long mode_checks;
  long fine_compared;
  long fine_values;
  long fine_bits;
  long trigger_counter_reads;
  long trigger_counter_frames;
  long trigger_counter_exact;
  long injections_timed;
  unsigned long modes_seen;  /* lanes 1, 2, 4; tree, raw; ToT on, off; prefix tables 0 to 7;
                               fine_time */
  ND_VEC(long) arrival_latency;
  unsigned register_value[256];
  int register_seen[256];
  long merge_counter_checks;
  long merge_counter_exact;
  long forwarded_streams;
  long cut_streams;
  long forwarded_payloads;
  long forwarded_readbacks;
  long readbacks_off_lane;
  long forward_predictions;
  long forward_predictions_exact;
  long owed_cuts;
  long forward_heads;
};

static nd_stats_t *stats;

static int compare_hit(const void *a, const void *b) {
  const nd_hit_t *x = a, *y = b;
  if (x->row != y->row) return x->row - y->row;
  if (x->col != y->col) return x->col - y->col;
  return x->tot - y->tot;
}

static int compare_long(const void *a, const void *b) {
  long x = *(const long *)a, y = *(const long *)b;
  return x < y ? -1 : x > y;
}

/* Triggers rejected in the run of one marker */
static void take_rejected(nd_epoch_t *state, long from, long to, long item) {
  for (long t = from; t < to; t++) {
    state->triggers.data[t].accepted = 0;
    state->triggers.data[t].item = item;
    stats->rejected++;
  }
}

/* Triggers against events and markers, in order */
static void match_items(nd_epoch_t *state, nd_decoder_t *decoder, long first, long last, int cut) {
  long t = 0;
  long count = state->triggers.size;
  int self_offset = -1;
  long bcid_offset = -1;
  long saturated = -1;

  for (long i = first; i < last; i++) {
    nd_item_t *item = &decoder->items.data[i];
    if (item->kind == ND_ITEM_MARKER) {
      long start = t;
      nd_check();
      if (t >= count) {
        nd_error("item %ld: marker L1ID %u count %u, but every trigger is accounted for", i - first,
                 item->first_l1id, item->count);
        saturated = -1;
        continue;
      }

      /* A run behind a saturated count may go on unmarked up to this marker's first trigger */
      if (saturated >= 0) {
        while (start < count && state->triggers.data[start].l1id != item->first_l1id) start++;
        if (start == count) start = t;
      }
      if (item->first_l1id != state->triggers.data[start].l1id) {
        nd_error("item %ld: marker first L1ID %u, expected %u (trigger at crossing %ld)", i - first,
                 item->first_l1id, state->triggers.data[start].l1id,
                 state->triggers.data[start].crossing);
      }
      take_rejected(state, t, start, saturated);
      t = start;

      nd_check();
      if (item->count > count - t) {
        nd_error("item %ld: marker first L1ID %u count %u, but only %ld triggers are left",
                 i - first, item->first_l1id, item->count, count - t);
      }
      take_rejected(state, t, item->count > count - t ? count : t + item->count, i);
      t = item->count > count - t ? count : t + item->count;
      saturated = item->count == MARKER_SATURATED ? i : -1;
      stats->markers++;
      continue;
    }

    /* Event: find its trigger, allowing a few unexplained ones to be skipped, or any number
       behind a saturated marker */
    {
      long found = -1;
      for (long j = t; j < count && (saturated >= 0 || j < t + 64); j++) {
        nd_trigger_t *trigger = &state->triggers.data[j];
        int tag_ok = trigger->self ? 1 : item->ext_tag == trigger->ext_tag;
        int l1id_ok = !item->mode.l1id_enable || item->l1id == trigger->l1id;
        if (tag_ok && l1id_ok && (int)((item->flags >> 1) & 1) == trigger->self) {
          found = j;
          break;
        }
      }
      nd_check();
      if (found < 0) {
        nd_error("item %ld: event tag 0x%02x L1ID %u matches no trigger (next expected tag 0x%02x "
                 "L1ID %u at crossing %ld)",
                 i - first, item->ext_tag, item->l1id,
                 t < count ? state->triggers.data[t].ext_tag : 0,
                 t < count ? state->triggers.data[t].l1id : 0,
                 t < count ? state->triggers.data[t].crossing : -1L);
        saturated = -1;
        continue;
      }
      if (found > t && saturated >= 0) {
        take_rejected(state, t, found, saturated);
      } else if (found > t) {
        nd_error("triggers %ld to %ld (first at crossing %ld, tag 0x%02x) have neither event nor "
                 "marker",
                 t, found - 1, state->triggers.data[t].crossing, state->triggers.data[t].ext_tag);
      }
      t = found;
      saturated = -1;
    }
    {
      nd_trigger_t *trigger = &state->triggers.data[t];
      trigger->accepted = 1;
      trigger->item = i;
      stats->events++;
      nd_check();
      if (item->flags & 1) nd_error("item %ld: reserved flag set", i - first);
      if (trigger->self) {
        int offset = (int)((item->ext_tag - trigger->ext_tag) & 0x7F);
        if (self_offset < 0 && offset <= 1) self_offset = offset;
        if (offset != self_offset) {
          nd_error("item %ld: self-trigger tag 0x%02x, expected 0x%02x", i - first, item->ext_tag,
                   (trigger->ext_tag + (unsigned)(self_offset < 0 ? 0 : self_offset)) & 0x7F);
        }
      }
      if (item->mode.bcid_enable) {
        unsigned expected;
        nd_check();
        if (trigger->bcr != LONG_MIN) {
          expected = (unsigned)((trigger->crossing - trigger->bcr) & 0xFFF);
        } else if (!trigger->self && trigger->crossing >= state->aligned_from) {
          /* The first strobe taken after reset has BCID 0 */
          expected = (unsigned)((trigger->crossing - state->aligned_from) & 0xFFF);
        } else {
          if (bcid_offset < 0) bcid_offset = (long)((item->bcid - (unsigned long)trigger->crossing) & 0xFFF);
          expected = (unsigned)((trigger->crossing + bcid_offset) & 0xFFF);
        }
        if (item->bcid != expected) {
          nd_error("item %ld: event tag 0x%02x BCID 0x%03x, expected 0x%03x (crossing %ld)", i - first,
                   item->ext_tag, item->bcid, expected, trigger->crossing);
        }
      }
      ND_PUSH(stats->latency, item->last_crossing - trigger->crossing);
      ND_PUSH(stats->arrival_latency, item->last_crossing - trigger->arrival);
      t++;
    }
  }
  if (t < count && saturated >= 0) {
    nd_note("%ld triggers from crossing %ld go on the run of a saturated marker with no event after "
            "it",
            count - t, state->triggers.data[t].crossing);
    take_rejected(state, t, count, saturated);
    t = count;
  }
  if (t < count) {
    if (cut) {
      nd_note("%ld triggers of this reset period were cut off by the reset", count - t);
    } else {
      nd_error("%ld triggers have no event or marker at the end of the run (first: crossing %ld, "
               "tag 0x%02x, L1ID %u)",
               count - t, state->triggers.data[t].crossing, state->triggers.data[t].ext_tag,
               state->triggers.data[t].l1id);
    }
    for (; t < count; t++) state->triggers.data[t].item = -2;
  }
}

/* Crossings either side of a close in which the table may or may not have seen it */
enum { CLOSE_MARGIN = 2 };

/* Crossing in which a trigger's tag closes, low and high. The window of an external trigger
   is known only from the applies of the first settles_known settles, and either value counts
   where one of them may have come first. */
static void close_bounds(const nd_epoch_t *state, const nd_trigger_t *trigger, long settles_known,
                         long *low, long *high) {
  int narrow = 1, wide = 1;
  if (trigger->self) {
    narrow = wide = trigger->window;
  } else {
    for (long s = 0; s < settles_known && s < state->settles.size; s++) {
      const nd_settle_t *settle = &state->settles.data[s];
      if (trigger->arrival > settle->apply_high) {
        narrow = wide = settle->window;
      } else if (trigger->arrival >= settle->apply_low) {
        if (settle->window < narrow) narrow = settle->window;
        if (settle->window > wide) wide = settle->window;
      }
    }
  }
  *low = trigger->crossing + narrow - 1 + DECIDE_DELAY;
  *high = trigger->crossing + wide - 1 + DECIDE_DELAY;
}

/* Accepted triggers of the reset period in order. For each trigger, the accepted trigger
   that last took the tag it would get, or -1, because tags go round robin over the accepted
   triggers. Runs of tens of thousands of rejections are checked, so this is worked out once
   instead of by a search back from every trigger. */
typedef struct {
  long *accepted;
  long accepted_count;
  long *owner;
} accept_order_t;

static void accept_order(const nd_epoch_t *state, accept_order_t *order) {
  long count = state->triggers.size;
  order->accepted = malloc((size_t)(count + 1) * sizeof(long));
  order->owner = malloc((size_t)(count + 1) * sizeof(long));
  order->accepted_count = 0;
  for (long j = 0; j < count; j++) {
    const nd_trigger_t *trigger = &state->triggers.data[j];
    long taken = order->accepted_count;
    order->owner[j] = taken >= TABLE_ENTRIES ? order->accepted[taken - TABLE_ENTRIES] : -1;
    if (trigger->item >= 0 && trigger->accepted) order->accepted[order->accepted_count++] = j;
  }
}

static void free_accept_order(accept_order_t *order) {
  free(order->accepted);
  free(order->owner);
}

/* Accepted triggers before trigger j whose events left in its arrival crossing or later */
static long held_at(const nd_epoch_t *state, const nd_decoder_t *decoder,
                    const accept_order_t *order, long j) {
  long held = 0;
  for (long a = 0; a < order->accepted_count && order->accepted[a] < j; a++) {
    const nd_trigger_t *earlier = &state->triggers.data[order->accepted[a]];
    if (decoder->items.data[earlier->item].last_crossing >= state->triggers.data[j].arrival) held++;
  }
  return held;
}

/* Whether the tag trigger j would get may still have been open at its arrival */
static int tag_open_possible(const nd_epoch_t *state, const accept_order_t *order, long j) {
  long owner = order->owner[j], low, high;
  if (owner < 0) return 0;
  close_bounds(state, &state->triggers.data[owner], state->settles.size, &low, &high);
  return high + CLOSE_MARGIN >= state->triggers.data[j].arrival;
}

/* Settling bounds and the plausibility of every rejection */
static void check_rejections(nd_epoch_t *state, nd_decoder_t *decoder, int any_timeout) {
  accept_order_t order;
  for (long s = 0; s < state->settles.size; s++) {
    nd_settle_t *settle = &state->settles.data[s];
    long latest = settle->write, closed = settle->write;
    int held_past_event = 0;
    for (long j = 0; j < state->triggers.size; j++) {
      nd_trigger_t *trigger = &state->triggers.data[j];
      const nd_item_t *item;
      long close_low, close_high;
      if (trigger->arrival > settle->write || !trigger->accepted) continue;
      item = &decoder->items.data[trigger->item];
      if (item->last_crossing > latest) latest = item->last_crossing;
      if (item->timeouts.size > 0) held_past_event = 1;
      close_bounds(state, trigger, s, &close_low, &close_high);
      if (close_high > latest) latest = close_high;
      if (close_low - 1 > closed) closed = close_low - 1;
    }

    /* Only the entries held at the write keep the table from emptying, and only one
       that a column timed out on can be held after its event has left. With every
       column disabled an event leaves before its tag closes, so the apply also waits
       for the last close of a trigger accepted before the write. The write and the
       close are each placed to within a crossing, so the apply may come one crossing
       before that close as counted here. */
    settle->apply_low = closed;
    settle->apply_high = held_past_event ? LONG_MAX / 4 : latest + 2;
    nd_note("latency %d and window %d written in crossing %ld, applied in crossings %ld to %ld",
            settle->latency, settle->window, settle->write, settle->apply_low, settle->apply_high);
  }

  accept_order(state, &order);
  for (long j = 0; j < state->triggers.size; j++) {
    nd_trigger_t *trigger = &state->triggers.data[j];
    int settling_possible = 0, settling_certain = 0;
    if (trigger->item < 0) continue;
    for (long s = 0; s < state->settles.size; s++) {
      const nd_settle_t *settle = &state->settles.data[s];
      if (trigger->arrival > settle->write &&
          trigger->arrival < settle->apply_low + SETTLE_CROSSINGS)
        settling_certain = 1;
      if (trigger->arrival > settle->write &&
          trigger->arrival <= settle->apply_high + SETTLE_CROSSINGS + 2)
        settling_possible = 1;
    }
    nd_check();
    if (trigger->accepted) {
      long owner = order.owner[j];
      if (settling_certain) {
        nd_error("trigger at crossing %ld (tag 0x%02x) accepted in crossing %ld while settling",
                 trigger->crossing, trigger->ext_tag, trigger->arrival);
      }
      if (owner >= 0) {
        long low, high;
        close_bounds(state, &state->triggers.data[owner], state->settles.size, &low, &high);
        nd_check();
        if (low > trigger->arrival + CLOSE_MARGIN) {
          nd_error("trigger at crossing %ld (L1ID %u) accepted in crossing %ld, but the trigger "
                   "that last took its tag (L1ID %u) closes in crossing %ld",
                   trigger->crossing, trigger->l1id, trigger->arrival,
                   state->triggers.data[owner].l1id, low);
        }
      }
      continue;
    }
    if (settling_possible || any_timeout || tag_open_possible(state, &order, j)) continue;
    {
      long held = held_at(state, decoder, &order, j);
      if (held < TABLE_ENTRIES) {
        nd_error("trigger at crossing %ld (L1ID %u) rejected, but at most %ld table entries were "
                 "held, the tag it would take had closed and no settling was in progress",
                 trigger->crossing, trigger->l1id, held);
      }
    }
  }
  free_accept_order(&order);
}

/* Hits of one event */

typedef struct {
  int row, col, tot;
  int optional;
  int used;
  long crossing;
  int fine, offset, fine_known;
} expected_hit_t;

static int compare_expected(const void *a, const void *b) {
  const expected_hit_t *x = a, *y = b;
  if (x->row != y->row) return x->row - y->row;
  if (x->col != y->col) return x->col - y->col;
  return x->tot - y->tot;
}

static long find_hit(const nd_item_t *item, int row, int col) {
  long low = 0, high = item->hits.size;
  while (low < high) {
    long middle = (low + high) / 2;
    const nd_hit_t *hit = &item->hits.data[middle];
    if (hit->row < row || (hit->row == row && hit->col < col)) {
      low = middle + 1;
    } else {
      high = middle;
    }
  }
  return low;
}

/* Whether a seen hit can stand for an expected one: position always, the ToT of a required
   hit, and the fine fields of a hit whose crossings are defined */
static int hit_fits(const expected_hit_t *hit, const nd_hit_t *seen, int pass, int tot_off,
                    int fine_time) {
  if (seen->row != hit->row || seen->col != hit->col) return 0;
  if (pass <= HIT_MAY_BE_LOST && !tot_off && seen->tot != hit->tot) return 0;
  if (fine_time && hit->fine_known && pass <= HIT_OPTIONAL &&
      (seen->fine != hit->fine || seen->offset != hit->offset))
    return 0;
  return 1;
}

static void report_fine(long event_index, const nd_item_t *item, const nd_trigger_t *trigger,
                        const expected_hit_t *hit, const nd_hit_t *seen) {
  nd_error("event %ld (tag 0x%02x, trigger crossing %ld): hit row %d col %d in window crossing "
           "%d with fine value %d, expected crossing %d and value %d (-1: none)",
           event_index, item->ext_tag, trigger->crossing, hit->row, hit->col, seen->offset,
           seen->fine, hit->offset, hit->fine);
}

static void compare_event(const nd_epoch_t *state, long event_index, const nd_trigger_t *trigger,
                          const nd_item_t *item, expected_hit_t *expected, long count,
                          unsigned long long relaxed_columns) {
  unsigned char *used = calloc((size_t)item->hits.size + 1, 1);
  int tot_off = item->mode.tot_off;
  int fine_time = (int)item->mode.fine_time;
  if (count > 1) qsort(expected, (size_t)count, sizeof(expected_hit_t), compare_expected);

  /* Required hits and those that may be lost, both with their ToT, then optional ones by
     position, then forbidden. Each kind first takes the hits that fit in full, then reports
     what is left. */
  for (int pass = HIT_REQUIRED; pass <= HIT_COLUMN_OFF; pass++) {
    for (long e = 0; e < count; e++) {
      expected_hit_t *hit = &expected[e];
      if (hit->optional != pass) continue;
      nd_check();
      for (long k = find_hit(item, hit->row, hit->col); k < item->hits.size; k++) {
        const nd_hit_t *seen = &item->hits.data[k];
        if (seen->row != hit->row || seen->col != hit->col) break;
        if (used[k] || !hit_fits(hit, seen, pass, tot_off, fine_time)) continue;
        used[k] = 1;
        hit->used = 1;
        if (fine_time && hit->fine_known && pass <= HIT_OPTIONAL) {
          stats->fine_compared++;
          if (hit->fine >= 0) stats->fine_values++;
        }
        break;
      }
      if (hit->used && pass == HIT_FULL_REGION) {
        nd_error("event %ld (tag 0x%02x, trigger crossing %ld): hit row %d col %d seen, but its "
                 "region had all eight slots occupied",
                 event_index, item->ext_tag, trigger->crossing, hit->row, hit->col);
      }
      if (hit->used && pass == HIT_COLUMN_OFF) {
        nd_error("event %ld (tag 0x%02x, trigger crossing %ld): hit row %d col %d seen, but its "
                 "column was disabled before the trigger",
                 event_index, item->ext_tag, trigger->crossing, hit->row, hit->col);
      }
    }
    if (pass > HIT_OPTIONAL) continue;

    for (long e = 0; e < count; e++) {
      expected_hit_t *hit = &expected[e];
      long k = find_hit(item, hit->row, hit->col);
      const nd_hit_t *seen = NULL;
      if (hit->optional != pass || hit->used) continue;
      for (; k < item->hits.size; k++) {
        if (item->hits.data[k].row != hit->row || item->hits.data[k].col != hit->col) break;
        if (used[k]) continue;
        seen = &item->hits.data[k];
        break;
      }

      /* A hit of a region that may have been full is either there in full or missing. Where
         its position holds a hit of another ToT, that hit is reported unexpected below. */
      if (pass == HIT_MAY_BE_LOST) continue;

      /* An optional hit that is there must carry its fine fields */
      if (pass == HIT_OPTIONAL) {
        if (seen != NULL && fine_time && hit->fine_known) {
          used[k] = 1;
          report_fine(event_index, item, trigger, hit, seen);
        }
        continue;
      }
      {
        int column = hit->col / 8;
        int timed_out = 0;
        for (long t = 0; t < item->timeouts.size; t++) {
          if (item->timeouts.data[t] == column) timed_out = 1;
        }
        if (timed_out || ((relaxed_columns >> column) & 1)) continue;
      }
      if (seen == NULL) {
        nd_error("event %ld (tag 0x%02x, trigger crossing %ld): hit row %d col %d ToT %d missing",
                 event_index, item->ext_tag, trigger->crossing, hit->row, hit->col, hit->tot);
      } else if (!tot_off && seen->tot != hit->tot) {
        nd_error("event %ld (tag 0x%02x, trigger crossing %ld): hit row %d col %d expected ToT %d, "
                 "seen ToT %d",
                 event_index, item->ext_tag, trigger->crossing, hit->row, hit->col, hit->tot,
                 seen->tot);
        used[k] = 1;
      } else {
        report_fine(event_index, item, trigger, hit, seen);
        used[k] = 1;
      }
    }
  }
  for (long k = 0; k < item->hits.size; k++) {
    nd_check();
    if (fine_time && (item->hits.data[k].offset < 0 || item->hits.data[k].offset >= trigger->window)) {
      nd_error("event %ld (tag 0x%02x, trigger crossing %ld): hit row %d col %d in crossing %d of "
               "a window of %d",
               event_index, item->ext_tag, trigger->crossing, item->hits.data[k].row,
               item->hits.data[k].col, item->hits.data[k].offset, trigger->window);
    }
    if (used[k]) continue;
    if (item->hits.data[k].row >= state->rows || item->hits.data[k].col >= state->cols) {
      nd_error("event %ld (tag 0x%02x): hit row %d col %d outside the matrix", event_index,
               item->ext_tag, item->hits.data[k].row, item->hits.data[k].col);
    } else {
      nd_error("event %ld (tag 0x%02x, trigger crossing %ld, window %ld to %ld): unexpected hit row "
               "%d col %d ToT %d",
               event_index, item->ext_tag, trigger->crossing, trigger->window_low,
               trigger->window_high, item->hits.data[k].row, item->hits.data[k].col,
               item->hits.data[k].tot);
    }
  }
  free(used);
}

/* A hit stored before its column is disabled is sent only with events that left before the
   disable, may be sent with those in flight, and is never sent for a trigger after it. A
   trigger that comes after the column is enabled again selects a slot that was still waiting
   at both resyncs, which is decided as usual, so its hits are sent. */
static void column_rules(const nd_epoch_t *state, const nd_trigger_t *trigger,
                         const nd_item_t *item, expected_hit_t *expected, long count) {
  for (long e = 0; e < count; e++) {
    expected_hit_t *hit = &expected[e];
    int column = hit->col / 8;
    long change, back_on;
    if (hit->optional > HIT_OPTIONAL) continue;
    change = nd_model_column_change_after(state, column, hit->crossing + 1, NULL);
    if (change == LONG_MAX || item->last_crossing < change) continue;
    back_on = nd_model_column_change_after(state, column, change + 1, NULL);
    if (back_on != LONG_MAX && trigger->arrival >= back_on - COLUMN_REACH &&
        nd_model_column_change_after(state, column, back_on + 1, NULL) > item->last_crossing) {
      if (trigger->arrival < back_on + COLUMN_REACH) hit->optional = HIT_OPTIONAL;
      continue;
    }
    hit->optional = trigger->arrival >= change + COLUMN_REACH ? HIT_COLUMN_OFF : HIT_OPTIONAL;
  }
}

/* Hits of each pixel in each event against the outcomes of its edges in the window. Where no
   column timed out or changed its enable, a stored slot is in every event that selects it and a
   lost one in none. An event must then hold at least the stored edges of a pixel, with the
   stored count of each tie that lies in its window in full, and at most those and the
   undecided edges besides. */
static void check_pixel_counts(const nd_epoch_t *state, const nd_decoder_t *decoder) {
  long *group_of_edge = malloc((size_t)(state->edges.size + 1) * sizeof(long));
  for (long g = 0; g < state->groups.size; g++) {
    const nd_group_t *group = &state->groups.data[g];
    for (int e = 0; e < group->edge_count; e++) group_of_edge[group->first_edge + e] = g;
  }

  for (long g = 0; g < state->groups.size; g++) {
    const nd_group_t *group = &state->groups.data[g];
    for (int s = 0; s < group->select_count; s++) {
      const nd_trigger_t *trigger = &state->triggers.data[state->selects.data[group->first_select + s]];
      const nd_item_t *item = &decoder->items.data[trigger->item];
      for (int e = 0; e < group->edge_count; e++) {
        long index = group->first_edge + e, first = index;
        const nd_edge_t *edge = &state->edges.data[index];
        int row = edge->pixel / state->cols, col = edge->pixel % state->cols;
        long leads[4], low = 0, undecided = 0, hits = 0;
        int tie_seen[4], ties = 0, uncertain = 0, earlier = 0;

        /* Each pixel once an event, at its first edge in the window */
        while (first > 0 && state->edges.data[first - 1].region == edge->region &&
               state->edges.data[first - 1].crossing >= trigger->window_low) {
          first--;
          if (state->edges.data[first].pixel == edge->pixel) earlier = 1;
        }
        if (earlier) continue;

        for (long k = index; k < state->edges.size; k++) {
          const nd_edge_t *other = &state->edges.data[k];
          const nd_group_t *owner = &state->groups.data[group_of_edge[k]];
          if (other->region != edge->region || other->crossing > trigger->window_high) break;
          if (other->pixel != edge->pixel) continue;
          if (other->uncertain) uncertain = 1;
          if (owner->status == ND_GROUP_STORED) {
            low++;
          } else if (owner->status == ND_GROUP_UNKNOWN) {
            int t = 0;
            undecided++;
            if (owner->tie < 0 || ties == 4) continue;
            while (t < ties && leads[t] != owner->tie) t++;
            if (t == ties) {
              leads[ties] = owner->tie;
              tie_seen[ties++] = 0;
            }
            tie_seen[t]++;
          }
        }
        if (uncertain) continue;
        for (int t = 0; t < ties; t++) {
          const nd_group_t *lead = &state->groups.data[leads[t]];
          if (tie_seen[t] != lead->tie_size) continue;
          low += lead->tie_stored;
          undecided -= lead->tie_size;
        }
        for (long k = find_hit(item, row, col); k < item->hits.size; k++) {
          if (item->hits.data[k].row != row || item->hits.data[k].col != col) break;
          hits++;
        }
        nd_check();
        if (hits < low || hits > low + undecided) {
          nd_error("event of trigger crossing %ld (tag 0x%02x): pixel row %d col %d has %ld hits, "
                   "but the outcomes of its edges in crossings %ld to %ld allow %ld to %ld",
                   trigger->crossing, item->ext_tag, row, col, hits, trigger->window_low,
                   trigger->window_high, low, low + undecided);
        }
      }
    }
  }
  free(group_of_edge);
}

static void check_events(nd_epoch_t *state, nd_decoder_t *decoder) {
  long triggers = state->triggers.size;
  long *first = calloc((size_t)triggers + 1, sizeof(long));
  long *fill = calloc((size_t)triggers + 1, sizeof(long));
  expected_hit_t *expected;
  long total = 0;
  long event_number = 0;
  long resync_reach = nd_resync_reach(state, decoder);
  ND_VEC(long) timed_out; /* pairs: last crossing of the event, columns */

  memset(&timed_out, 0, sizeof(timed_out));
  for (long g = 0; g < state->groups.size; g++) {
    const nd_group_t *group = &state->groups.data[g];
    if (group->status == ND_GROUP_STORED) stats->hits_stored += group->edge_count;
    if (group->status == ND_GROUP_LOST) stats->hits_lost += group->edge_count;
    if (group->status == ND_GROUP_UNKNOWN) stats->hits_unknown += group->edge_count;
    for (int s = 0; s < group->select_count; s++) {
      first[state->selects.data[group->first_select + s]] += group->edge_count;
    }
  }
  stats->hits_offered += state->edges.size;
  for (long j = 0; j < triggers; j++) {
    long size = first[j];
    first[j] = total;
    total += size;
  }
  expected = calloc((size_t)total + 1, sizeof(expected_hit_t));
  for (long g = 0; g < state->groups.size; g++) {
    const nd_group_t *group = &state->groups.data[g];
    for (int s = 0; s < group->select_count; s++) {
      long j = state->selects.data[group->first_select + s];
      for (int e = 0; e < group->edge_count; e++) {
        const nd_edge_t *edge = &state->edges.data[group->first_edge + e];
        expected_hit_t *hit = &expected[first[j] + fill[j]++];
        hit->row = edge->pixel / state->cols;
        hit->col = edge->pixel % state->cols;
        hit->tot = edge->tot;
        hit->crossing = edge->crossing;
        hit->fine = edge->fine;
        hit->offset = (int)(edge->crossing - state->triggers.data[j].window_low);
        hit->fine_known = edge->fine_known;
        if (group->status == ND_GROUP_LOST && group->forced) {
          hit->optional = HIT_FULL_REGION;
        } else if (edge->uncertain) {
          hit->optional = HIT_OPTIONAL;
        } else {
          hit->optional = group->status == ND_GROUP_STORED ? HIT_REQUIRED : HIT_MAY_BE_LOST;
        }
      }
    }
  }

  for (long j = 0; j < triggers; j++) {
    const nd_trigger_t *trigger = &state->triggers.data[j];
    const nd_item_t *item;
    unsigned long long relaxed = 0;
    if (!trigger->accepted || trigger->item < 0) continue;
    item = &decoder->items.data[trigger->item];

    /* A column that timed out may be resynced, dropping data decided before that */
    for (long r = 0; r + 1 < timed_out.size; r += 2) {
      if (trigger->crossing + trigger->window - 1 + DECIDE_DELAY <= timed_out.data[r] + resync_reach)
        relaxed |= (unsigned long long)timed_out.data[r + 1];
    }
    if (item->mode.tot_off) {
      for (long e = 0; e < fill[j]; e++) expected[first[j] + e].tot = -1;
    }
    column_rules(state, trigger, item, &expected[first[j]], fill[j]);
    for (long e = 0; e < fill[j]; e++) {
      int kind = expected[first[j] + e].optional;
      if (kind <= HIT_MAY_BE_LOST && ((relaxed >> (expected[first[j] + e].col / 8)) & 1))
        kind = HIT_OPTIONAL;
      stats->expected_kind[kind]++;
    }
    compare_event(state, event_number, trigger, item, &expected[first[j]], fill[j], relaxed);
    {
      unsigned long long columns = 0;
      for (long t = 0; t < item->timeouts.size; t++) columns |= 1ULL << item->timeouts.data[t];
      if (columns) {
        ND_PUSH(timed_out, item->last_crossing);
        ND_PUSH(timed_out, (long)columns);
      }
      stats->timeouts += item->timeouts.size;
      nd_check();
      if (nd_options->no_timeouts && item->timeouts.size > 0) {
        nd_error("event %ld (tag 0x%02x, trigger crossing %ld): column-timeout token for column "
                 "%d, where the scenario expects none",
                 event_number, item->ext_tag, trigger->crossing, item->timeouts.data[0]);
      }
    }
    stats->records += item->records;
    stats->address_bits += item->address_bits;
    stats->fine_bits += item->fine_bits;
    if (!item->mode.raw_map) {
      stats->tree_records += item->records;
      stats->tree_bits += item->map_bits;
    }
    event_number++;
  }
  free(expected);
  free(first);
  free(fill);
  ND_FREE(timed_out);
}

/* Analog injections seen against expected */
static int compare_injection(const void *a, const void *b) {
  const nd_injection_t *x = a, *y = b;
  if (x->crossing != y->crossing) return x->crossing < y->crossing ? -1 : 1;
  return x->pixel - y->pixel;
}

/* inject_o rises after the crossing edge of f-1 and falls after that of f, which the seen rise
   is matched on. A pulse seen with its phases must also last exactly from edge to edge. */
static void check_injections(nd_epoch_t *state) {
  long e = 0, s = 0;
  nd_injection_t *expected = state->injections_expected.data;
  nd_injection_t *seen = state->injections_seen.data;
  long expected_count = state->injections_expected.size, seen_count = state->injections_seen.size;
  for (long i = 0; i < expected_count; i++)
    expected[i].crossing = nd_model_crossing_of_cycle(nd_model_edge_cycle(expected[i].fire - 1) + 1);
  if (expected_count > 1) qsort(expected, (size_t)expected_count, sizeof(nd_injection_t), compare_injection);
  if (seen_count > 1) qsort(seen, (size_t)seen_count, sizeof(nd_injection_t), compare_injection);
  while (e < expected_count || s < seen_count) {
    int order = e >= expected_count ? 1 : s >= seen_count ? -1 : compare_injection(&expected[e], &seen[s]);
    nd_check();
    if (order == 0) {
      long fire = expected[e].fire;
      long rise = nd_model_edge_cycle(fire - 1) + 1, fall = nd_model_edge_cycle(fire) + 1;
      if (seen[s].rise_phase >= 0) {
        long seen_rise = nd_model_crossing_start(seen[s].crossing) + seen[s].rise_phase;
        nd_check();
        if (seen_rise != rise) {
          nd_error("injection of pixel %d in crossing %ld: inject_o rose at phase %d of crossing "
                   "%ld, expected %ld cycles after the edge of crossing %ld",
                   seen[s].pixel, fire, seen[s].rise_phase, seen[s].crossing, 1 + seen_rise - rise,
                   fire - 1);
        } else if (seen[s].fall_phase >= 0) {
          long seen_fall = nd_model_crossing_start(seen[s].fall_crossing) + seen[s].fall_phase;
          nd_check();
          if (seen_fall != fall) {
            nd_error("injection of pixel %d in crossing %ld: inject_o high for %ld cycles, "
                     "expected %ld",
                     seen[s].pixel, fire, seen_fall - seen_rise, fall - rise);
          }
          stats->injections_timed++;
        } else if (nd_model_crossing_of_cycle(fall) < state->end - 1) {
          nd_error("injection of pixel %d in crossing %ld: inject_o did not fall", seen[s].pixel,
                   fire);
        }
      }
      e++;
      s++;
    } else if (order < 0) {
      if (expected[e].crossing < state->end - 1) {
        nd_error("injection of pixel %d expected in crossing %ld not seen", expected[e].pixel,
                 expected[e].crossing);
      }
      e++;
    } else {
      nd_error("injection of pixel %d in crossing %ld not expected", seen[s].pixel, seen[s].crossing);
      s++;
    }
  }
}

/* A drain after self-trigger mode is switched off is predicted from the last self trigger made
   before the switch, which holds only when that trigger was accepted and so closes */
static void check_drain_bounds(const nd_epoch_t *state) {
  for (long d = 0; d < state->drain_bounds.size; d++) {
    for (long j = 0; j < state->triggers.size; j++) {
      const nd_trigger_t *trigger = &state->triggers.data[j];
      if (!trigger->self || trigger->crossing != state->drain_bounds.data[d]) continue;
      nd_check();
      if (!trigger->accepted && trigger->item >= 0) {
        nd_error("self trigger for crossing %ld, the last before a switch-off of self-trigger "
                 "mode, was rejected, and the model does not predict the drain after it",
                 trigger->crossing);
      }
      break;
    }
  }
}

/* Stored leading edges before a crossing, when no region can have overflowed */
static int hits_stored_before(const nd_epoch_t *state, long crossing, long *stored) {
  *stored = 0;
  for (long g = 0; g < state->groups.size; g++) {
    const nd_group_t *group = &state->groups.data[g];
    if (group->crossing >= crossing + COUNT_MARGIN) continue;
    if (group->crossing > crossing - COUNT_MARGIN) return 0;
    if (group->status != ND_GROUP_STORED || !group->forced) return 0;
    for (int e = 0; e < group->edge_count; e++) {
      if (state->edges.data[group->first_edge + e].uncertain) return 0;
    }
    *stored += group->edge_count;
  }
  return 1;
}

/* HITS_LOST and HITS_STORED reads, exact while every slot outcome is forced */
static void predict_hit_counters(nd_epoch_t *state) {
  const int counters[2] = {MON_HITS_LOST, MON_HITS_STORED};
  unsigned holding[2] = {0, 0};
  int known[2] = {0, 0};
  for (long k = 0; k < state->reads.size; k++) {
    nd_readback_t *read = &state->reads.data[k];
    for (int c = 0; c < 2; c++) {
      unsigned low = MONITOR_BASE + 2 * (unsigned)counters[c];
      long stored;
      if (read->source != 0 || (read->address != low && read->address != low + 1)) continue;
      if (read->address == low) {
        known[c] = read->crossing < state->monitor_clear &&
                   hits_stored_before(state, read->crossing, &stored);
        if (known[c]) {
          unsigned long value = counters[c] == MON_HITS_STORED ? (unsigned long)stored : 0;
          read->data = (unsigned)value & 0xFFFF;
          holding[c] = (unsigned)(value >> 16) & 0xFFFF;
        }
      } else if (known[c]) {
        read->data = holding[c];
      }
      if (known[c]) {
        read->mask = 0xFFFF;
        stats->hit_counter_reads++;
      }
    }
  }
}

/*
 * Column-timeout tokens against the token upsets of the scenario. A lost token
 * leaves its tag and every later one waiting on that column, so events time out
 * there until the second bound resyncs the column. The owed time counts only
 * the cycles in which the column owes a late done marker, so the resync is not
 * bounded in crossings. Instead the tokens of one upset must come in a run of
 * consecutive events that ends before the last event, every token must belong
 * to such a run, and every upset must cost at least one token.
 */
typedef struct {
  long tokens;
  long first_last;  /* last crossing of the first event with a token for the upset */
  long recovered;   /* last crossing of the first event after the run without a token */
} upset_effect_t;

static upset_effect_t *trace_upsets(nd_epoch_t *state, nd_decoder_t *decoder, int cut,
                                    long *unexplained) {
  long upsets = state->upsets.size / 2;
  upset_effect_t *effect = calloc((size_t)upsets + 1, sizeof(upset_effect_t));
  *unexplained = 0;
  for (long u = 0; u < upsets; u++) {
    effect[u].first_last = LONG_MAX;
    effect[u].recovered = LONG_MAX;
  }

  for (long j = 0; j < state->triggers.size; j++) {
    const nd_trigger_t *trigger = &state->triggers.data[j];
    const nd_item_t *item;
    if (!trigger->accepted || trigger->item < 0) continue;
    item = &decoder->items.data[trigger->item];

    /* A run ends at the first event without a token on its column */
    for (long u = 0; u < upsets; u++) {
      int column = (int)state->upsets.data[2 * u + 1];
      int token = 0;
      if (effect[u].tokens == 0 || effect[u].recovered != LONG_MAX) continue;
      for (long t = 0; t < item->timeouts.size; t++) token |= item->timeouts.data[t] == column;
      if (!token) effect[u].recovered = item->last_crossing;
    }

    for (long t = 0; t < item->timeouts.size; t++) {
      int column = item->timeouts.data[t];
      long found = -1;
      for (long u = 0; u < upsets && found < 0; u++) {
        long crossing = state->upsets.data[2 * u];
        if (state->upsets.data[2 * u + 1] != column || item->last_crossing < crossing) continue;
        if (effect[u].recovered != LONG_MAX) continue;
        found = u;
      }
      if (found < 0) {
        (*unexplained)++;
        if (upsets > 0) {
          nd_check();
          nd_error("event of trigger crossing %ld (tag 0x%02x): column-timeout token for column "
                   "%d, which no token upset explains",
                   trigger->crossing, item->ext_tag, column);
        }
        continue;
      }
      effect[found].tokens++;
      if (effect[found].first_last == LONG_MAX) effect[found].first_last = item->last_crossing;
    }
  }

  for (long u = 0; u < upsets; u++) {
    if (cut) continue;
    nd_check();
    if (effect[u].tokens == 0) {
      nd_error("token upset in column %ld at crossing %ld cost no column-timeout token",
               state->upsets.data[2 * u + 1], state->upsets.data[2 * u]);
    } else if (effect[u].recovered == LONG_MAX) {
      nd_error("token upset in column %ld at crossing %ld: the column still timed out in the "
               "last event, so it was never resynced",
               state->upsets.data[2 * u + 1], state->upsets.data[2 * u]);
    } else {
      nd_note("token upset in column %ld at crossing %ld: %ld column-timeout tokens, the first "
              "in an event that left in crossing %ld, the run over by crossing %ld",
              state->upsets.data[2 * u + 1], state->upsets.data[2 * u], effect[u].tokens,
              effect[u].first_last, effect[u].recovered);
    }
  }
  return effect;
}

/* COLUMN_TIMEOUTS and COLUMN_RESYNCS reads: timeouts from the tokens seen, resyncs from the
   enable changes and the upsets, exact while no timeout or resync can be near the read */
static void predict_column_counters(nd_epoch_t *state, nd_decoder_t *decoder, int cut) {
  long unexplained;
  long upsets = state->upsets.size / 2;
  upset_effect_t *effect = trace_upsets(state, decoder, cut, &unexplained);
  int counters[2] = {MON_COLUMN_TIMEOUTS, MON_COLUMN_RESYNCS};
  unsigned holding[2] = {0, 0};
  int known[2] = {0, 0};

  for (long k = 0; k < state->reads.size; k++) {
    nd_readback_t *read = &state->reads.data[k];
    for (int c = 0; c < 2; c++) {
      unsigned low = MONITOR_BASE + 2 * (unsigned)counters[c];
      long value = 0;
      if (read->source != 0 || (read->address != low && read->address != low + 1)) continue;
      if (read->address == low + 1) {
        if (known[c]) {
          read->data = holding[c];
          read->mask = 0xFFFF;
          stats->column_counter_reads++;
        }
        continue;
      }
      known[c] = read->crossing < state->monitor_clear;
      if (counters[c] == MON_COLUMN_TIMEOUTS) {
        for (long j = 0; j < state->triggers.size && known[c]; j++) {
          const nd_trigger_t *trigger = &state->triggers.data[j];
          const nd_item_t *item;
          if (!trigger->accepted || trigger->item < 0) continue;
          item = &decoder->items.data[trigger->item];
          if (item->timeouts.size == 0) continue;
          if (item->last_crossing < read->crossing) {
            value += item->timeouts.size;
          } else if (trigger->arrival <= read->crossing + COUNTER_READ_REACH) {
            known[c] = 0;
          }
        }
      } else {
        int columns = state->cols / 8;
        int *level = malloc((size_t)columns * sizeof(int));
        for (int column = 0; column < columns; column++) level[column] = 1;
        if (unexplained > 0 && nd_resync_reach(state, decoder) > 0) known[c] = 0;
        for (long i = 0; i < state->column_changes.size && known[c]; i++) {
          const nd_column_change_t *change = &state->column_changes.data[i];
          if (change->column >= columns || change->enable == level[change->column]) continue;
          level[change->column] = change->enable;
          if (change->crossing + COLUMN_REACH < read->crossing) {
            value++;
          } else if (change->crossing <= read->crossing + COLUMN_REACH) {
            known[c] = 0;
          }
        }
        free(level);
        for (long u = 0; u < upsets && known[c]; u++) {
          if (effect[u].tokens == 0 || state->upsets.data[2 * u] >= read->crossing) continue;
          if (effect[u].recovered < read->crossing) {
            value++;
          } else {
            known[c] = 0;
          }
        }
      }
      if (known[c]) {
        read->data = (unsigned)value & 0xFFFF;
        read->mask = 0xFFFF;
        holding[c] = (unsigned)(value >> 16) & 0xFFFF;
        stats->column_counter_reads++;
      }
    }
  }
  free(effect);
}

/* Reads of the counters the scenario needs exact */
static void require_exact_counters(const nd_epoch_t *state) {
  const int counters[3] = {MON_HITS_LOST, MON_COLUMN_TIMEOUTS, MON_COLUMN_RESYNCS};
  if (!nd_options->exact_counters) return;
  for (long k = 0; k < state->reads.size; k++) {
    const nd_readback_t *read = &state->reads.data[k];
    for (int c = 0; c < 3; c++) {
      unsigned low = MONITOR_BASE + 2 * (unsigned)counters[c];
      if (read->source != 0 || (read->address != low && read->address != low + 1)) continue;
      nd_check();
      if (read->mask != 0xFFFF) {
        nd_error("read of monitor counter %d in crossing %ld cannot be predicted exactly, which "
                 "the scenario needs",
                 counters[c], read->crossing);
      }
    }
  }
}

/* Service frame positions on every lane. A lane loads its ratio M when it chooses a service
   frame, and when it chooses any frame while M is 0. A write reaches the lanes within 8 cycles
   of its strobe, and we know only the crossing of each take, so a choice in the crossing of a
   write may load either value. Each lane therefore follows a few candidate states. */
enum { RATIO_STATES = 8 };

typedef struct {
  int ratio;
  long position;
} ratio_state_t;

/* Ratios a lane may load when it chooses a frame in this crossing */
static int ratio_choices(const nd_epoch_t *state, long crossing, int *values) {
  int count = 1;
  values[0] = 50;
  for (long i = 0; i + 1 < state->ratio_writes.size; i += 2) {
    long write = state->ratio_writes.data[i];
    int value = (int)state->ratio_writes.data[i + 1] == 1 ? 2 : (int)state->ratio_writes.data[i + 1];
    if (write < crossing) {
      values[0] = value;
      count = 1;
    } else if (write == crossing && count < 2) {
      values[count++] = value;
    }
  }
  return count;
}

static int add_ratio_state(ratio_state_t *states, int count, int ratio, long position) {
  for (int i = 0; i < count; i++) {
    if (states[i].ratio == ratio && states[i].position == position) return count;
  }
  if (count == RATIO_STATES) return count;
  states[count].ratio = ratio;
  states[count].position = position;
  return count + 1;
}

static void check_service_positions(const nd_epoch_t *state, const nd_decoder_t *decoder) {
  if (nd_options->free_service_positions) {
    nd_note("service frame positions not checked in this run");
    return;
  }
  for (int lane = 0; lane < ND_LANES; lane++) {
    ratio_state_t states[RATIO_STATES] = {{50, 0}};
    int count = 1;
    long chosen = -1;
    for (long f = 0; f < decoder->lane_frames[lane].size; f++) {
      long crossing = decoder->lane_frames[lane].data[f] >> 2;
      int service = (int)(decoder->lane_frames[lane].data[f] & 1);
      ratio_state_t next[RATIO_STATES];
      int next_count = 0, values[2], choices;
      choices = ratio_choices(state, chosen, values);
      nd_check();
      for (int i = 0; i < count; i++) {
        int due = states[i].ratio != 0 && states[i].position == states[i].ratio - 1;
        if (due != service) continue;
        for (int v = 0; v < choices; v++) {
          if (service || states[i].ratio == 0) {
            next_count = add_ratio_state(next, next_count, values[v], 0);
          } else {
            next_count = add_ratio_state(next, next_count, states[i].ratio, states[i].position + 1);
          }
        }
      }
      if (next_count == 0) {
        nd_error("lane %d crossing %ld: frame %ld is %s, but with SERVICE_RATIO use %d it is at "
                 "position %ld",
                 lane, crossing, f, service ? "a service frame" : "no service frame",
                 states[0].ratio, states[0].position);
        break;
      }
      memcpy(states, next, sizeof(states));
      count = next_count;
      chosen = crossing;
    }
  }
}

/* A layout bit of 1 says that source_field is active, which it can be only after a write that
   sets it. The bits are 0 while the field is off, so frames are then as without merging. */
static int source_field_possible(const nd_epoch_t *state, long crossing) {
  for (long i = 0; i + 2 < state->mode_writes.size; i += 3) {
    if (state->mode_writes.data[i] <= crossing && ((state->mode_writes.data[i + 1] >> 10) & 1))
      return 1;
  }
  return 0;
}

static void check_layout_bits(const nd_epoch_t *state, const nd_decoder_t *decoder) {
  for (long n = 0; n < decoder->services.size; n++) {
    const nd_service_t *service = &decoder->services.data[n];
    int layout;
    if (service->epoch != decoder->epoch) continue;
    layout = (int)(service->type == ND_BLOCK_MONITOR ? (service->payload >> 32) & 1
                                                     : (service->payload >> 18) & 1);
    nd_check();
    if (layout && !source_field_possible(state, service->crossing)) {
      nd_error("lane %d crossing %ld: service frame 0x%016llx states the source field layout, "
               "which OUTPUT_MODE never set",
               service->lane, service->crossing, service->payload);
    }
  }
  for (long n = 0; n < decoder->layout_idles.size; n++) {
    long crossing = decoder->layout_idles.data[n].crossing;
    if (decoder->layout_idles.data[n].epoch != decoder->epoch) continue;
    nd_check();
    if (!source_field_possible(state, crossing)) {
      nd_error("crossing %ld: idle frame states the source field layout, which OUTPUT_MODE never "
               "set",
               crossing);
    }
  }
}

/* Every lane's first frame after reset is an idle frame with layout bit 0 */
static void check_first_frames(const nd_decoder_t *decoder) {
  if (nd_options->free_service_positions) return;
  for (int lane = 0; lane < ND_LANES; lane++) {
    if (decoder->frames[lane] == 0) continue;
    nd_check();
    if (decoder->first_sync[lane] != ND_SYNC_CONTROL ||
        decoder->first_payload[lane] != (unsigned long long)ND_BLOCK_IDLE << 56) {
      nd_error("lane %d: first frame after reset has sync header %u and payload 0x%016llx, "
               "where an idle frame with layout 0 is due",
               lane, decoder->first_sync[lane], decoder->first_payload[lane]);
    }
  }
}

/* DATA_PACE values a lane may use when it chooses a frame in this crossing; the smaller one
   bounds the gap between two data frames of the chip's own */
static int pace_at(const nd_epoch_t *state, long crossing) {
  int pace = 0, smallest;
  for (long i = 0; i + 1 < state->pace_writes.size; i += 2) {
    if (state->pace_writes.data[i] < crossing) pace = (int)state->pace_writes.data[i + 1];
  }
  smallest = pace;
  for (long i = 0; i + 1 < state->pace_writes.size; i += 2) {
    if (state->pace_writes.data[i] == crossing && state->pace_writes.data[i + 1] < smallest)
      smallest = (int)state->pace_writes.data[i + 1];
  }
  return smallest < 2 ? 0 : smallest;
}

static void check_pace(const nd_epoch_t *state, const nd_decoder_t *decoder) {
  if (state->pace_writes.size == 0) return;
  for (int lane = 0; lane < ND_LANES; lane++) {
    long previous = -1;
    for (long f = 0; f < decoder->lane_frames[lane].size; f++) {
      long frame = decoder->lane_frames[lane].data[f];
      long chosen;
      int pace;
      if (!((frame >> 1) & 1)) continue;
      chosen = f > 0 ? decoder->lane_frames[lane].data[f - 1] >> 2 : state->start;
      pace = pace_at(state, chosen);
      nd_check();
      if (previous >= 0 && pace > 0 && f - previous < pace) {
        nd_error("lane %d crossing %ld: data frame of the chip's own %ld frames after the one "
                 "before, with DATA_PACE %d",
                 lane, frame >> 2, f - previous, pace);
      }
      previous = f;
    }
  }
}

/*
 * Trigger counters. Every trigger offered to the table is in the table by phase 4 of its
 * arrival crossing, and a register read or a service frame takes its value in one crossing,
 * so a trigger is counted before it when it arrived in an earlier crossing and may be in the
 * same one. A clear works the same way. The counter that a rejection goes to is known only
 * when the table cannot have been full or settling cannot have been in progress, and a
 * trigger cut off by a reset may have gone either way.
 */
enum { TRIGGER_COUNTERS = 5 };

static const int trigger_counters[TRIGGER_COUNTERS] = {
    MON_TRIGGERS_RECEIVED, MON_TRIGGERS_ACCEPTED, MON_REJECTED_FULL, MON_REJECTED_SETTLING,
    MON_SELF_TRIGGERS};

/* Counters a trigger goes to: bit set in certain if always, in possible if maybe */
static void trigger_classes(const nd_epoch_t *state, const nd_decoder_t *decoder,
                            const accept_order_t *order, long j, int any_timeout,
                            unsigned *certain, unsigned *possible) {
  const nd_trigger_t *trigger = &state->triggers.data[j];
  int settling = 0, full = any_timeout;
  *certain = 1u << 0;
  *possible = 1u << 0;
  if (trigger->self) {
    *certain |= 1u << 4;
    *possible |= 1u << 4;
  }
  if (trigger->item < 0) {
    *possible |= 7u << 1;
    return;
  }
  if (trigger->accepted) {
    *certain |= 1u << 1;
    *possible |= 1u << 1;
    return;
  }
  for (long s = 0; s < state->settles.size; s++) {
    const nd_settle_t *settle = &state->settles.data[s];
    if (trigger->arrival >= settle->write &&
        trigger->arrival <= settle->apply_high + SETTLE_CROSSINGS + 2)
      settling = 1;
  }
  if (held_at(state, decoder, order, j) >= TABLE_ENTRIES || tag_open_possible(state, order, j))
    full = 1;
  if (full == settling) {
    *possible |= 3u << 2;
  } else {
    *certain |= (full ? 1u : 2u) << 2;
    *possible |= (full ? 1u : 2u) << 2;
  }
}

/* Bounds of the trigger counters as seen in this crossing */
static void trigger_counter_bounds(const nd_epoch_t *state, const unsigned *certain,
                                   const unsigned *possible, long seen, long *low, long *high) {
  for (int c = 0; c < TRIGGER_COUNTERS; c++) low[c] = high[c] = 0;
  for (long j = 0; j < state->triggers.size; j++) {
    long arrival = state->triggers.data[j].arrival;
    int surely = arrival < seen, maybe = arrival <= seen;
    for (long i = 0; i < state->monitor_clears.size; i++) {
      long clear = state->monitor_clears.data[i];
      if (clear >= arrival && clear <= seen) surely = 0;
      if (clear > arrival && clear < seen) maybe = 0;
    }
    for (int c = 0; c < TRIGGER_COUNTERS; c++) {
      if (surely && ((certain[j] >> c) & 1)) low[c]++;
      if (maybe && ((possible[j] >> c) & 1)) high[c]++;
    }
  }
}

static void check_trigger_counters(nd_epoch_t *state, const nd_decoder_t *decoder,
                                   int any_timeout) {
  long count = state->triggers.size;
  unsigned *certain = malloc((size_t)(count + 1) * sizeof(unsigned));
  unsigned *possible = malloc((size_t)(count + 1) * sizeof(unsigned));
  long low[TRIGGER_COUNTERS], high[TRIGGER_COUNTERS];
  accept_order_t order;
  accept_order(state, &order);
  for (long j = 0; j < count; j++)
    trigger_classes(state, decoder, &order, j, any_timeout, &certain[j], &possible[j]);
  free_accept_order(&order);

  /* Register reads, the high half only straight after the low half of the same counter */
  for (long k = 0; k < state->reads.size; k++) {
    const nd_readback_t *read = &state->reads.data[k];
    for (int c = 0; c < TRIGGER_COUNTERS; c++) {
      unsigned address = MONITOR_BASE + 2 * (unsigned)trigger_counters[c];
      long value;
      if (read->source != 0 || read->address != address || !read->answered) continue;
      trigger_counter_bounds(state, certain, possible, read->crossing, low, high);
      value = (long)read->value;
      nd_check();
      if (high[c] < 0x10000 && (value < low[c] || value > high[c])) {
        nd_error("read of monitor counter %d in crossing %ld: low half %ld, expected %ld to %ld",
                 trigger_counters[c], read->crossing, value, low[c], high[c]);
      }
      stats->trigger_counter_reads++;
      if (low[c] == high[c]) stats->trigger_counter_exact++;
      if (k + 1 < state->reads.size && state->reads.data[k + 1].source == 0 &&
          state->reads.data[k + 1].address == address + 1 && state->reads.data[k + 1].answered &&
          low[c] >> 16 == high[c] >> 16) {
        nd_check();
        if ((long)state->reads.data[k + 1].value != low[c] >> 16) {
          nd_error("read of monitor counter %d in crossing %ld: high half %u, expected %ld",
                   trigger_counters[c], state->reads.data[k + 1].crossing,
                   state->reads.data[k + 1].value, low[c] >> 16);
        }
      }
    }
  }

  /* Monitor frames, valued when the lane chose them */
  for (long n = 0; n < decoder->services.size; n++) {
    const nd_service_t *service = &decoder->services.data[n];
    int counter = nd_monitor_index(service->payload);
    long value = (long)(service->payload & 0xFFFFFFFFULL);
    if (service->type != ND_BLOCK_MONITOR || service->epoch != decoder->epoch) continue;
    for (int c = 0; c < TRIGGER_COUNTERS; c++) {
      if (counter != trigger_counters[c]) continue;
      trigger_counter_bounds(state, certain, possible, service->chosen_crossing, low, high);
      nd_check();
      if (value < low[c] || value > high[c]) {
        nd_error("lane %d crossing %ld: monitor frame of counter %d shows %ld, expected %ld to "
                 "%ld as chosen in crossing %ld",
                 service->lane, service->crossing, counter, value, low[c], high[c],
                 service->chosen_crossing);
      }
      stats->trigger_counter_frames++;
      if (low[c] == high[c]) stats->trigger_counter_exact++;
    }
  }
  free(certain);
  free(possible);
}

/* Service frames in the order the lanes chose them, lowest lane first on a tie */
static const nd_service_t *sort_services;

static int compare_choice(const void *a, const void *b) {
  long x = *(const long *)a, y = *(const long *)b;
  const nd_service_t *p = &sort_services[x], *q = &sort_services[y];
  if (p->chosen != q->chosen) return p->chosen < q->chosen ? -1 : 1;
  if (p->lane != q->lane) return p->lane - q->lane;
  return x < y ? -1 : x > y;
}

/* Per-core counter reads, exact while every slot outcome of the core is forced and no leading
   edge of it is near the read */
static void predict_core_counters(nd_epoch_t *state) {
  int region_cols = state->cols / 2;
  for (long k = 0; k < state->reads.size; k++) {
    nd_readback_t *read = &state->reads.data[k];
    int core_column, core_row, known = 1;
    unsigned long value = 0;
    if (read->source != 2 && read->source != 3) continue;
    core_column = (int)(read->address >> 6) & 0x3F;
    core_row = (int)read->address & 0x3F;
    if (core_column >= state->cols / 8 || core_row >= state->rows / 8) continue;
    if (nd_model_column_change_after(state, core_column, LONG_MIN, NULL) <
        read->crossing + COUNT_MARGIN)
      continue;
    for (long g = 0; g < state->groups.size && known; g++) {
      const nd_group_t *group = &state->groups.data[g];
      int region_row = group->region / region_cols, region_col = group->region % region_cols;
      if (region_row / 4 != core_row || region_col / 4 != core_column) continue;
      if (group->crossing >= read->crossing + COUNT_MARGIN) continue;
      if (group->crossing > read->crossing - COUNT_MARGIN || !group->forced) known = 0;
      for (int e = 0; e < group->edge_count; e++) {
        if (state->edges.data[group->first_edge + e].uncertain) known = 0;
      }
      if ((read->source == 2 && group->status == ND_GROUP_STORED) ||
          (read->source == 3 && group->status == ND_GROUP_LOST))
        value += (unsigned long)group->edge_count;
    }
    if (!known) continue;
    read->data = (unsigned)value & 0xFFFF;
    read->mask = 0xFFFF;
    stats->core_counter_reads++;
  }
}

/* Whether an input may be enabled in the active MERGE_CONTROL from this crossing on. A write
   becomes active only at the input's next new-stream payload, so we take any write of an
   enable before the crossing as a possible one. */
static int merging_possible(const nd_epoch_t *state, long crossing) {
  for (long i = 0; i + 1 < state->merge_writes.size; i += 2) {
    if (state->merge_writes.data[i] <= crossing && (state->merge_writes.data[i + 1] & 0x49))
      return 1;
  }
  return 0;
}

/* Merging of neighbor chips' streams */

/* Crossings after a lock change in which the synchronized lock may still show the old level,
   and crossings from the release of rst_ni to the internal release (16 cycles) */
enum { INPUT_LOCK_REACH = 1, INTERNAL_RELEASE = 2 };

/* Crossings before the end of a run in which a received payload may still wait to be forwarded */
enum { FORWARD_DRAIN = 64 };

enum { MON_FORWARDED = 21, MON_FORWARD_DISCARDS = 24, MON_INPUT_ERRORS = 27, MON_INPUT_LOCK_LOSS = 30 };

/* What the model knows of each frame an input received */
typedef struct {
  int used;      /* 0 ignored, 1 used, 2 either */
  int layout;    /* layout of the input after this frame */
  int error;     /* bad sync header or unknown block type */
  int enabled;   /* 0, 1, or 2 for either, data frames only */
  long matched;  /* forwarded stream that took it, -1 for none */
  long taken;    /* crossing it was taken on a lane when forwarded */
  long chosen;   /* crossing the lane chose it, which takes it out of the FIFO */
  int predicted; /* forwarded by the rules: 0, 1, or 2 for either, data frames only */
  const char *reason;  /* why a data payload must not be forwarded */
} input_state_t;

/* Lock level of an input at a crossing, 2 while the synchronizer may show either */
static int input_lock_at(const nd_epoch_t *state, int input, long crossing) {
  int level = 0, either = 0;
  for (long i = 0; i + 1 < state->input_locks[input].size; i += 2) {
    long change = state->input_locks[input].data[i];
    int value = (int)state->input_locks[input].data[i + 1];
    if (change > crossing) break;
    if (value != level && crossing <= change + INPUT_LOCK_REACH) either = 1;
    if (crossing > change + INPUT_LOCK_REACH) either = 0;
    level = value;
  }
  return either ? 2 : level;
}

/* Whether the lock of an input fell after crossing `after` and by crossing `until` */
static int input_lock_fell(const nd_epoch_t *state, int input, long after, long until) {
  int level = 0;
  for (long i = 0; i + 1 < state->input_locks[input].size; i += 2) {
    long change = state->input_locks[input].data[i];
    int value = (int)state->input_locks[input].data[i + 1];
    if (change > until) break;
    if (level && !value && change > after) return 1;
    level = value;
  }
  return 0;
}

/* Used frames: received while locked and out of reset, less the first one after the reset and
   after each rise of the synchronized lock */
static void classify_inputs(const nd_epoch_t *state, int input, input_state_t *frames) {
  long count = state->inputs[input].size;
  int pending = 1, either = 0, layout = 0;
  for (long f = 0; f < count; f++) {
    const nd_input_frame_t *frame = &state->inputs[input].data[f];
    unsigned type = (unsigned)(frame->plain >> 56);
    int lock = input_lock_at(state, input, frame->crossing);
    input_state_t *seen = &frames[f];
    memset(seen, 0, sizeof(*seen));
    seen->matched = -1;

    /* The link delivers nothing while the lock is low, so a fall may lie between two frames */
    if (f > 0 && input_lock_fell(state, input, state->inputs[input].data[f - 1].crossing,
                                 frame->crossing)) {
      pending = 1;
      either = 0;
      layout = 0;
    }
    if (frame->crossing < state->release - 1) {
      lock = 0;
    } else if (frame->crossing <= state->release + INTERNAL_RELEASE && lock == 1) {
      lock = 2;
    }
    if (lock == 0) {
      seen->used = 0;
      pending = 1;
      either = 0;
      layout = 0;
    } else if (lock == 2) {
      seen->used = 2;
      pending = 1;
      either = 1;
    } else if (pending) {
      seen->used = either ? 2 : 0;
      pending = 0;
      either = 0;
    } else {
      seen->used = 1;
    }
    if (frame->sync != ND_SYNC_DATA && frame->sync != ND_SYNC_CONTROL) {
      seen->error = 1;
    } else if (frame->sync == ND_SYNC_CONTROL && seen->used != 0) {
      if (type == ND_BLOCK_IDLE) {
        layout = (int)(frame->plain & 1);
      } else if (type == ND_BLOCK_MONITOR) {
        layout = (int)((frame->plain >> 32) & 1);
      } else if (type == ND_BLOCK_READBACK) {
        layout = (int)((frame->plain >> 18) & 1);
      } else if (type != ND_BLOCK_CUT) {
        seen->error = 1;
      }
    }
    seen->layout = layout;
  }
}

/* MERGE_CONTROL enable of an input held at a crossing, 2 when a write changed it near there */
static int input_enable_written(const nd_epoch_t *state, int input, long crossing) {
  int value = 0;
  for (long i = 0; i + 1 < state->merge_writes.size; i += 2) {
    long write = state->merge_writes.data[i];
    int enable = (int)(state->merge_writes.data[i + 1] >> (3 * input)) & 1;
    if (write > crossing + 1) break;
    if (write >= crossing - 1 && enable != value) return 2;
    value = enable;
  }
  return value;
}

/* MERGE_CONTROL lane of an input held at a crossing, -1 when a write changed it near there */
static int input_lane_written(const nd_epoch_t *state, int input, long crossing) {
  int value = 0;
  for (long i = 0; i + 1 < state->merge_writes.size; i += 2) {
    long write = state->merge_writes.data[i];
    int lane = (int)(state->merge_writes.data[i + 1] >> (3 * input + 1)) & 3;
    if (write > crossing + 1) break;
    if (write >= crossing - 1 && lane != value) return -1;
    value = lane;
  }
  return value;
}

/* The active enable changes only at a new-stream payload of the input, so each data payload
   goes with the enable written when the last new-stream payload before it arrived */
static void input_enables(const nd_epoch_t *state, int input, input_state_t *frames) {
  int active = 0;
  for (long f = 0; f < state->inputs[input].size; f++) {
    const nd_input_frame_t *frame = &state->inputs[input].data[f];
    if (frame->sync != ND_SYNC_DATA) continue;
    if ((frame->plain >> 63) && frames[f].used != 0) {
      int written = input_enable_written(state, input, frame->crossing);
      active = frames[f].used == 2 && written != active ? 2 : written;
    }
    frames[f].enabled = active;
  }
}

static int find_input_data(const nd_epoch_t *state, int input, const input_state_t *frames,
                           long from, unsigned long long payload, long before) {
  for (long f = from; f < state->inputs[input].size; f++) {
    const nd_input_frame_t *frame = &state->inputs[input].data[f];
    if (frame->crossing > before) return -1;
    if (frame->sync != ND_SYNC_DATA || frames[f].matched >= 0) continue;
    if (frame->plain == payload) return (int)f;
  }
  return -1;
}

/* Next data frame of an input after frame f, -1 for none */
static long next_input_data(const nd_epoch_t *state, int input, long f) {
  for (long g = f + 1; g < state->inputs[input].size; g++) {
    if (state->inputs[input].data[g].sync == ND_SYNC_DATA) return g;
  }
  return -1;
}

/* Forwarded streams by lane, then by arrival */
static const nd_forward_stream_t *sort_streams;

static int compare_lane_arrival(const void *a, const void *b) {
  const nd_forward_stream_t *x = &sort_streams[*(const long *)a];
  const nd_forward_stream_t *y = &sort_streams[*(const long *)b];
  if (x->lane != y->lane) return x->lane - y->lane;
  return x->first < y->first ? -1 : x->first > y->first;
}

/*
 * Every forwarded stream must be a run of consecutive data payloads of its input, starting at
 * a new-stream payload, received while the input was used, in the source field layout and with
 * source bits 0. On each lane one source's streams come in arrival order.
 */
static void match_forwarded(const nd_epoch_t *state, nd_decoder_t *decoder, int input,
                            input_state_t *frames) {
  long from[ND_LANES] = {0, 0, 0, 0};
  long *order = malloc(((size_t)decoder->forward_streams.size + 1) * sizeof(long));
  long count = 0;

  /* Match in arrival order on each lane rather than by stream number. Numbers wrap at 16, and
     more than eight streams of an input can pass unforwarded while it is disabled. */
  for (long n = 0; n < decoder->forward_streams.size; n++) {
    const nd_forward_stream_t *stream = &decoder->forward_streams.data[n];
    if (stream->epoch == decoder->epoch && stream->source == input + 1) order[count++] = n;
  }
  sort_streams = decoder->forward_streams.data;
  if (count > 1) qsort(order, (size_t)count, sizeof(long), compare_lane_arrival);

  for (long i = 0; i < count; i++) {
    long n = order[i];
    nd_forward_stream_t *stream = &decoder->forward_streams.data[n];
    const nd_lane_word_t *list;
    unsigned long long first;
    long f;
    list = decoder->forwarded[input][stream->lane].data + stream->first;
    first = list[0].payload & ~(3ULL << 61);
    nd_check();
    f = find_input_data(state, input, frames, from[stream->lane], first, list[0].crossing);
    if (f < 0) {
      nd_error("lane %d crossing %ld: forwarded stream %u of source %d starts with payload "
               "0x%016llx, which input %d did not receive before then after its last stream on "
               "that lane",
               stream->lane, list[0].crossing, stream->number, input + 1, list[0].payload, input);
      continue;
    }
    stream->input_first = f;
    for (long k = 0; k < stream->payloads; k++) {
      const nd_input_frame_t *frame = &state->inputs[input].data[f];
      unsigned long long payload = list[k].payload & ~(3ULL << 61);
      if (k > 0) f = next_input_data(state, input, f);
      if (f < 0) {
        nd_error("lane %d crossing %ld: forwarded payload 0x%016llx of source %d after the last "
                 "data frame of input %d",
                 stream->lane, list[k].crossing, list[k].payload, input + 1, input);
        break;
      }
      frame = &state->inputs[input].data[f];
      nd_check();
      if (frame->plain != payload || frames[f].matched >= 0 || frame->crossing > list[k].crossing) {
        nd_error("lane %d crossing %ld: forwarded payload %ld of stream %u of source %d is "
                 "0x%016llx, where the next data payload of input %d (crossing %ld) is 0x%016llx",
                 stream->lane, list[k].crossing, k, stream->number, input + 1, list[k].payload,
                 input, frame->crossing, frame->plain);
        break;
      }
      if (frames[f].used == 0 || !frames[f].layout || ((frame->plain >> 61) & 3) != 0) {
        nd_error("lane %d crossing %ld: forwarded payload 0x%016llx of input %d was received "
                 "unlocked, in reset, as the first frame after a lock rise, outside the source "
                 "field layout or with source bits set",
                 stream->lane, list[k].crossing, list[k].payload, input);
      }
      frames[f].matched = n;
      frames[f].taken = list[k].crossing;
      frames[f].chosen = list[k].chosen_crossing;
      from[stream->lane] = f + 1;
    }
  }
  free(order);
}

/* Forwarding as the rules give it, payload by payload */

enum { FORWARD_FIFO = 16 };

static int both(int a, int b) { return a == 0 || b == 0 ? 0 : a == 1 && b == 1 ? 1 : 2; }

/* First crossing from `from` on in which a lane of the chip stated this layout anew */
static long layout_stated(const nd_decoder_t *decoder, long from, int layout) {
  for (long n = 0; n < decoder->layout_changes.size; n++) {
    const nd_layout_change_t *change = &decoder->layout_changes.data[n];
    if (change->epoch == decoder->epoch && change->crossing >= from && change->layout == layout)
      return change->crossing;
  }
  return LONG_MAX;
}

/* The chip's active source_field when an input frame of this crossing is sorted, 2 for either.
   A write changes it no earlier than its own crossing, and every lane states the active value,
   so a lane that states the new layout in a later crossing shows that the change is done. */
static int source_field_at(const nd_epoch_t *state, const nd_decoder_t *decoder, long crossing) {
  int known = 0, pending = 0, target = 0;
  long since = 0;
  for (long i = 0; i + 2 < state->mode_writes.size; i += 3) {
    long write = state->mode_writes.data[i];
    int value = (int)(state->mode_writes.data[i + 1] >> 10) & 1;
    if (write > crossing) break;
    if (pending && layout_stated(decoder, since, target) < write) {
      known = target;
      pending = 0;
    }
    if (pending ? value == target : value == known) continue;
    pending = 1;
    target = value;
    since = write;
  }
  if (!pending) return known;
  return layout_stated(decoder, since, target) < crossing ? target : 2;
}

/* Whether the FIFO has room for frame f: 1, 0 or 2 for either. A forwarded payload is held from
   its arrival to the crossing in which a lane chooses it, and it still counts as held in the
   cycle of that choice. Frame f is sorted in its arrival crossing or the next. */
static int fifo_room(const nd_epoch_t *state, int input, const input_state_t *frames, long f) {
  long crossing = state->inputs[input].data[f].crossing, maybe = 0, surely = 0;
  for (long g = 0; g < f; g++) {
    if (frames[g].matched < 0) continue;
    maybe += frames[g].chosen >= crossing;
    surely += frames[g].chosen > crossing + 1;
  }
  return maybe < FORWARD_FIFO ? 1 : surely >= FORWARD_FIFO ? 0 : 2;
}

/* A payload in the FIFO is lost when source_field turns off. Since the FIFO keeps arrival
   order, one that a later forwarded payload passed was never in it. */
static int may_be_flushed(const nd_epoch_t *state, int input, const input_state_t *frames, long f) {
  long crossing = state->inputs[input].data[f].crossing, passed = LONG_MAX;
  for (long g = f + 1; g < state->inputs[input].size; g++) {
    if (frames[g].matched >= 0 && frames[g].chosen < passed) passed = frames[g].chosen;
  }
  for (long i = 0; i + 2 < state->mode_writes.size; i += 3) {
    long write = state->mode_writes.data[i];
    if (write >= crossing - 1 && !((state->mode_writes.data[i + 1] >> 10) & 1) && passed >= write - 1)
      return 1;
  }
  return 0;
}

/* One data payload received used, with `forwarding` the state before it and after it. Returns
   0 where the payload's source bits stop forwarding. */
static int predict_payload(const nd_epoch_t *state, const nd_decoder_t *decoder, int input,
                           input_state_t *frames, long f, int enabled, int layout,
                           int *forwarding) {
  const nd_input_frame_t *frame = &state->inputs[input].data[f];
  input_state_t *seen = &frames[f];
  int field = source_field_at(state, decoder, frame->crossing), room;
  if (field == 0) *forwarding = 0;
  if (field == 2 && *forwarding) *forwarding = 2;
  if ((frame->plain >> 61) & 3) {
    *forwarding = 0;
    seen->reason = "source bits set";
    return 0;
  }
  room = fifo_room(state, input, frames, f);
  if (frame->plain >> 63) {
    *forwarding = both(both(enabled, layout), both(field, room));
    seen->reason = enabled == 0  ? "input disabled at the new-stream payload"
                   : layout == 0 ? "input layout off"
                   : field == 0  ? "source_field off"
                                 : "forward FIFO full";
  } else {
    seen->reason = *forwarding == 0 ? "forwarding had stopped, or never started in its stream"
                                    : "forward FIFO full";
    *forwarding = both(*forwarding, room);
  }
  seen->predicted = *forwarding;
  return 1;
}

/*
 * An input starts forwarding at a new-stream payload received used, with its active enable set,
 * its layout on, the chip's active source_field on, source bits 0 and room in its FIFO, and
 * stops at a full FIFO, source bits, an error frame, a lock fall, a layout turned off or the
 * source field turned off. Where the model cannot tell (the lock or a write near a frame, the
 * FIFO within a crossing), the payload may go either way, and what the lanes show then decides
 * the state from which the rules go on.
 */
static void predict_forwarding(const nd_epoch_t *state, const nd_decoder_t *decoder, int input,
                               input_state_t *frames) {
  int forwarding = 0, layout = 0, enabled = 0;
  for (long f = 0; f < state->inputs[input].size; f++) {
    const nd_input_frame_t *frame = &state->inputs[input].data[f];
    input_state_t *seen = &frames[f];
    unsigned type = (unsigned)(frame->plain >> 56);
    int data = frame->sync == ND_SYNC_DATA, start = data && (frame->plain >> 63);
    int stated = -1;

    if (frame->sync == ND_SYNC_CONTROL && !seen->error) {
      if (type == ND_BLOCK_IDLE) stated = (int)(frame->plain & 1);
      if (type == ND_BLOCK_MONITOR) stated = (int)((frame->plain >> 32) & 1);
      if (type == ND_BLOCK_READBACK) stated = (int)((frame->plain >> 18) & 1);
    }
    seen->predicted = 0;
    if (seen->used == 0) {
      forwarding = layout = 0;
      seen->reason = "received unlocked, in reset or as the first frame after a lock rise";
      continue;
    }
    if (start) enabled = seen->enabled;
    if (seen->used == 2) {
      forwarding = forwarding || start ? 2 : 0;
      layout = stated == 0 ? 0 : stated == 1 || layout ? 2 : 0;
      if (!data) continue;
      seen->predicted = forwarding;
      seen->reason = "received as the lock or reset changed";
    } else {
      if (seen->error) {
        forwarding = 0;
        continue;
      }
      if (stated >= 0) {
        layout = stated;
        if (!layout) forwarding = 0;
      }
      if (!data) continue;
      if (!predict_payload(state, decoder, input, frames, f, enabled, layout, &forwarding)) continue;
    }

    /* Where the rules leave a choice, the lanes show which was made */
    if (forwarding == 2 && seen->matched >= 0) forwarding = 1;
    if (forwarding == 2 && !may_be_flushed(state, input, frames, f)) forwarding = 0;
    if (seen->matched >= 0 && enabled == 2) enabled = 1;
    seen->enabled = enabled;
  }
}

/* Each data payload forwarded or not as predicted, and each stream on the lane that its
   new-stream payload named */
static void check_forwarding(const nd_epoch_t *state, const nd_decoder_t *decoder, int input,
                             const input_state_t *frames) {
  for (long f = 0; f < state->inputs[input].size; f++) {
    const nd_input_frame_t *frame = &state->inputs[input].data[f];
    const input_state_t *seen = &frames[f];
    if (frame->sync != ND_SYNC_DATA || seen->used == 0) continue;
    nd_check();
    if (seen->matched >= 0 && seen->predicted == 0) {
      nd_error("input %d crossing %ld: data payload 0x%016llx was forwarded, where the input "
               "drops it (%s)",
               input, frame->crossing, frame->plain, seen->reason);
    } else if (seen->matched < 0 && seen->predicted == 1 &&
               frame->crossing + FORWARD_DRAIN <= state->end &&
               !may_be_flushed(state, input, frames, f)) {
      nd_error("input %d crossing %ld: data payload 0x%016llx was never forwarded, where the "
               "input forwards it",
               input, frame->crossing, frame->plain);
    }
    stats->forward_predictions++;
    if (seen->predicted != 2) stats->forward_predictions_exact++;
  }
  for (long n = 0; n < decoder->forward_streams.size; n++) {
    const nd_forward_stream_t *stream = &decoder->forward_streams.data[n];
    long f = stream->input_first;
    int lane;
    if (stream->epoch != decoder->epoch || stream->source != input + 1 || f < 0 ||
        frames[f].used != 1)
      continue;
    lane = input_lane_written(state, input, state->inputs[input].data[f].crossing);
    if (lane < 0) continue;
    nd_check();
    if (lane != stream->lane) {
      nd_error("lane %d crossing %ld: forwarded stream %u of source %d, whose new-stream payload "
               "found lane %d in MERGE_CONTROL",
               stream->lane, stream->first_crossing, stream->number, input + 1, lane);
    }
  }
}

/*
 * A lane chooses an idle frame or a data frame of the chip's own only when no input forwarded on
 * it has a payload at the head of its forward FIFO. A payload is at the head once it has been
 * sorted and every earlier payload of its input has been chosen, on whichever lane. A cut frame
 * owed on another lane does not hold it back. The head is not timed to the cycle, so a lane is
 * given HEAD_REACH crossings from the later of these before it must choose the payload.
 */
enum { HEAD_REACH = 2 };

static long first_choice_from(const nd_decoder_t *decoder, int lane, long crossing) {
  long low = 0, high = decoder->choices[lane].size;
  while (low < high) {
    long middle = (low + high) / 2;
    if (decoder->choices[lane].data[middle].crossing < crossing) low = middle + 1;
    else high = middle;
  }
  return low;
}

static void check_forward_heads(const nd_epoch_t *state, const nd_decoder_t *decoder, int input,
                                const input_state_t *frames) {
  long previous = LONG_MIN / 2;
  for (long f = 0; f < state->inputs[input].size; f++) {
    const nd_input_frame_t *frame = &state->inputs[input].data[f];
    const input_state_t *seen = &frames[f];
    long head, c;
    int lane;
    if (seen->matched < 0) continue;
    lane = decoder->forward_streams.data[seen->matched].lane;
    head = (frame->crossing > previous ? frame->crossing : previous) + HEAD_REACH;
    previous = seen->chosen;
    nd_check();
    for (c = first_choice_from(decoder, lane, head); c < decoder->choices[lane].size; c++) {
      const nd_choice_t *choice = &decoder->choices[lane].data[c];
      if (choice->crossing >= seen->chosen) break;
      if (choice->kind != ND_CHOICE_IDLE && choice->kind != ND_CHOICE_OWN) continue;
      nd_error("lane %d crossing %ld: the lane chose %s, where payload 0x%016llx of input %d, "
               "received in crossing %ld, was at the head of its forward FIFO for this lane "
               "(it was chosen in crossing %ld)",
               lane, choice->crossing,
               choice->kind == ND_CHOICE_IDLE ? "an idle frame" : "a data frame of its own",
               frame->plain, input, frame->crossing, seen->chosen);
      break;
    }
    stats->forward_heads++;
  }
}

/* First crossing after `after` in which a lane of the chip stated layout 0, LONG_MAX for none */
static long layout_off_stated(const nd_decoder_t *decoder, long after) {
  for (long n = 0; n < decoder->layout_changes.size; n++) {
    const nd_layout_change_t *change = &decoder->layout_changes.data[n];
    if (change->epoch == decoder->epoch && change->crossing > after && change->layout == 0)
      return change->crossing;
  }
  return LONG_MAX;
}

/*
 * Cut frames owed after streams that ended at their end item. Forwarding that stops after a
 * payload of the current stream owes a cut frame on the stream's lane, and the input cannot
 * tell that the stream had ended, so a stop between the stream's last payload and the input's
 * next data payload owes one too. Only stops that the model is sure of are taken: an error
 * frame, a lock fall, or an idle or service frame that turns the layout off, with
 * source_field on throughout, and the chip's active source_field turning off, which a lane
 * shows by stating layout 0.
 *
 * The cut frame comes before any later choice of its lane other than a service frame or
 * another cut frame, once the stop and the stream's last payload are HEAD_REACH crossings
 * behind. A lane that is not pulled keeps it owed, and other lanes do not wait for it.
 */
static void check_owed_cuts(const nd_epoch_t *state, const nd_decoder_t *decoder, int input,
                            const input_state_t *frames) {
  for (long n = 0; n < decoder->forward_streams.size; n++) {
    const nd_forward_stream_t *stream = &decoder->forward_streams.data[n];
    const nd_lane_word_t *list = decoder->forwarded[input][stream->lane].data;
    long size = decoder->forwarded[input][stream->lane].size, last, stop = -1, next, field_off;
    long cut = -1, due, limit = LONG_MAX;
    if (stream->epoch != decoder->epoch || stream->source != input + 1 ||
        stream->status != ND_STREAM_ENDED || stream->input_first < 0)
      continue;
    for (last = stream->input_first, next = last; next >= 0; next = next_input_data(state, input, next)) {
      if (frames[next].matched != n) break;
      last = next;
    }

    for (long g = last + 1; g < state->inputs[input].size; g++) {
      const nd_input_frame_t *frame = &state->inputs[input].data[g];
      unsigned type = (unsigned)(frame->plain >> 56);
      limit = frame->crossing;
      if (input_lock_fell(state, input, state->inputs[input].data[g - 1].crossing,
                          frame->crossing)) {
        stop = frame->crossing;
        break;
      }
      if (frames[g].used != 1 || frames[g].error) {
        if (frames[g].used != 2) stop = frame->crossing;
        break;
      }
      if (frame->sync == ND_SYNC_DATA) break;
      if ((type == ND_BLOCK_IDLE && !(frame->plain & 1)) ||
          (type == ND_BLOCK_MONITOR && !((frame->plain >> 32) & 1)) ||
          (type == ND_BLOCK_READBACK && !((frame->plain >> 18) & 1))) {
        stop = frame->crossing;
        break;
      }
      limit = LONG_MAX;
    }
    if (source_field_at(state, decoder, state->inputs[input].data[last].crossing) != 1) continue;
    if (stop >= 0 && source_field_at(state, decoder, stop) != 1) stop = -1;

    /* The statement follows the change, so a frame received after it found forwarding stopped */
    field_off = layout_off_stated(decoder, state->inputs[input].data[last].crossing);
    if (field_off < limit && (stop < 0 || field_off < stop)) stop = field_off;
    if (stop < 0 || stop + FORWARD_DRAIN > state->end) continue;

    for (long k = stream->first + stream->payloads; k < size && list[k].cut; k++) {
      if ((list[k].payload >> 56) == ND_BLOCK_CUT) {
        cut = k;
        break;
      }
    }
    nd_check();
    stats->owed_cuts++;
    if (cut < 0) {
      nd_error("lane %d crossing %ld: no cut frame for source %d after its stream %u, though "
               "input %d stopped forwarding by crossing %ld",
               stream->lane, stream->last_crossing, input + 1, stream->number, input, stop);
      continue;
    }

    due = stop > frames[last].chosen ? stop : frames[last].chosen;
    due += HEAD_REACH;
    nd_check();
    for (long c = first_choice_from(decoder, stream->lane, due);
         c < decoder->choices[stream->lane].size; c++) {
      const nd_choice_t *choice = &decoder->choices[stream->lane].data[c];
      if (choice->crossing >= list[cut].chosen_crossing) break;
      if (choice->kind == ND_CHOICE_SERVICE || choice->kind == ND_CHOICE_CUT) continue;
      nd_error("lane %d crossing %ld: the lane chose another frame, where the cut frame for "
               "source %d owed after its stream %u since crossing %ld came first (it was chosen "
               "in crossing %ld)",
               stream->lane, choice->crossing, input + 1, stream->number, stop,
               list[cut].chosen_crossing);
      break;
    }
  }
}

/* First crossing in which a lane of the chip stated the source field layout, LONG_MAX for none */
static long layout_on_from(const nd_decoder_t *decoder) {
  long first = LONG_MAX;
  for (long n = 0; n < decoder->services.size; n++) {
    const nd_service_t *service = &decoder->services.data[n];
    int layout = (int)(service->type == ND_BLOCK_MONITOR ? (service->payload >> 32) & 1
                                                         : (service->payload >> 18) & 1);
    if (service->epoch == decoder->epoch && layout && service->crossing < first)
      first = service->crossing;
  }
  for (long n = 0; n < decoder->layout_idles.size; n++) {
    const nd_layout_idle_t *idle = &decoder->layout_idles.data[n];
    if (idle->epoch == decoder->epoch && idle->crossing < first) first = idle->crossing;
  }
  return first;
}

static int forwardable(const nd_input_frame_t *frame, const input_state_t *seen) {
  return frame->sync == ND_SYNC_DATA && seen->used == 1 && seen->layout && seen->enabled == 1 &&
         ((frame->plain >> 61) & 3) == 0;
}

/*
 * With forward_all, every data payload must be forwarded from the first new-stream payload that
 * the input receives used, enabled and in the source field layout after the chip's own lanes
 * have stated that layout (so its active source_field is on), to the end of the run.
 */
static void require_forwarded(const nd_epoch_t *state, const nd_decoder_t *decoder, int input,
                              const input_state_t *frames) {
  long layout_from = layout_on_from(decoder), started = -1;
  if (!nd_options->forward_all) return;
  for (long f = 0; f < state->inputs[input].size; f++) {
    const nd_input_frame_t *frame = &state->inputs[input].data[f];
    if (frame->crossing + FORWARD_DRAIN > state->end) break;
    if (started < 0 && (frame->crossing <= layout_from + 1 || !(frame->plain >> 63) ||
                        !forwardable(frame, &frames[f])))
      continue;
    if (started < 0) started = f;
    if (!forwardable(frame, &frames[f])) continue;
    nd_check();
    if (frames[f].matched < 0) {
      nd_error("input %d crossing %ld: data payload 0x%016llx never forwarded, where the "
               "scenario allows no discard",
               input, frame->crossing, frame->plain);
      return;
    }
  }
}

/* What each input received, for the run's log */
static void note_input(const nd_epoch_t *state, int input, const input_state_t *frames) {
  long data = 0, usable = 0, forwarded = 0, starts = 0;
  if (state->inputs[input].size == 0) return;
  for (long f = 0; f < state->inputs[input].size; f++) {
    const nd_input_frame_t *frame = &state->inputs[input].data[f];
    if (frame->sync != ND_SYNC_DATA) continue;
    data++;
    if (forwardable(frame, &frames[f])) {
      usable++;
      starts += (int)(frame->plain >> 63);
    }
    forwarded += frames[f].matched >= 0;
  }
  nd_note("input %d: %ld frames, %ld data payloads, %ld of them received locked, enabled and in "
          "the source field layout (%ld new-stream), %ld forwarded",
          input, state->inputs[input].size, data, usable, starts, forwarded);
}

/* Something counted between crossings earliest and latest, for sure or maybe */
typedef struct {
  long earliest;
  long latest;
  int certain;
} count_event_t;

typedef ND_VEC(count_event_t) count_list_t;

static void add_count(count_list_t *list, long earliest, long latest, int certain) {
  count_event_t event = {earliest, latest, certain};
  ND_PUSH(*list, event);
}

static void count_bounds(const nd_epoch_t *state, const count_list_t *list, long seen, long *low,
                         long *high) {
  *low = *high = 0;
  for (long i = 0; i < list->size; i++) {
    const count_event_t *event = &list->data[i];
    int surely = event->certain && event->latest < seen, maybe = event->earliest <= seen;
    for (long c = 0; c < state->monitor_clears.size; c++) {
      long clear = state->monitor_clears.data[c];
      if (clear >= event->earliest && clear <= seen) surely = 0;
      if (clear > event->latest && clear < seen) maybe = 0;
    }
    *low += surely;
    *high += maybe;
  }
}

/* Counters 21 to 32 in monitor frames and register reads */
static void check_input_counters(const nd_epoch_t *state, const nd_decoder_t *decoder, int input,
                                 const count_list_t *lists) {
  for (int kind = 0; kind < 4; kind++) {
    int counter = MON_FORWARDED + 3 * kind + input;
    long low, high;
    for (long n = 0; n < decoder->services.size; n++) {
      const nd_service_t *service = &decoder->services.data[n];
      long value = (long)(service->payload & 0xFFFFFFFFULL);
      if (service->type != ND_BLOCK_MONITOR || service->epoch != decoder->epoch ||
          nd_monitor_index(service->payload) != counter)
        continue;
      count_bounds(state, &lists[kind], service->chosen_crossing, &low, &high);
      nd_check();
      if (value < low || value > high) {
        nd_error("lane %d crossing %ld: monitor frame of counter %d shows %ld, expected %ld to "
                 "%ld as chosen in crossing %ld",
                 service->lane, service->crossing, counter, value, low, high,
                 service->chosen_crossing);
      }
      stats->merge_counter_checks++;
      if (low == high) stats->merge_counter_exact++;
    }
    for (long k = 0; k < state->reads.size; k++) {
      const nd_readback_t *read = &state->reads.data[k];
      unsigned address = counter == ND_MONITORS_ALL - 1 ? 0x3E : MONITOR_BASE + 2 * (unsigned)counter;
      if (read->source != 0 || read->address != address || !read->answered)
        continue;
      count_bounds(state, &lists[kind], read->crossing, &low, &high);
      nd_check();
      if (high < 0x10000 && ((long)read->value < low || (long)read->value > high)) {
        nd_error("read of monitor counter %d in crossing %ld: low half %u, expected %ld to %ld",
                 counter, read->crossing, read->value, low, high);
      }
      stats->merge_counter_checks++;
      if (low == high) stats->merge_counter_exact++;
    }
  }
}

/* A payload that never went into the FIFO counts within 20 cycles of its arrival. One that the
   FIFO lost when source_field turned off counts then, which we do not see, so after such a
   write it counts for sure only once a later payload of the input has been taken, because the
   FIFO keeps arrival order. */
enum { DISCARD_REACH = 2 };

static int source_field_off_after(const nd_epoch_t *state, long crossing) {
  for (long i = 0; i + 2 < state->mode_writes.size; i += 3) {
    if (state->mode_writes.data[i] >= crossing - 1 && !((state->mode_writes.data[i + 1] >> 10) & 1))
      return 1;
  }
  return 0;
}

/* The counts of one input. A forwarded payload counts when a lane chooses it, so by its take.
   Errors and lock losses count as they arrive, give or take the synchronizer. */
static void input_counts(const nd_epoch_t *state, int input, const input_state_t *frames,
                         count_list_t *lists) {
  long count = state->inputs[input].size;
  long later_take = LONG_MAX;
  int level = 0;
  for (long f = count - 1; f >= 0; f--) {
    const nd_input_frame_t *frame = &state->inputs[input].data[f];
    const input_state_t *seen = &frames[f];
    if (seen->matched >= 0) {
      add_count(&lists[0], frame->crossing, seen->taken, 1);
      if (seen->taken < later_take) later_take = seen->taken;
      continue;
    }
    if (seen->error && seen->used != 0) {
      add_count(&lists[2], frame->crossing, frame->crossing + INPUT_LOCK_REACH, seen->used == 1);
    }
    if (frame->sync == ND_SYNC_DATA && seen->used != 0 && seen->enabled != 0) {
      int certain = seen->used == 1 && seen->enabled == 1;
      long latest = frame->crossing + DISCARD_REACH;
      if (source_field_off_after(state, frame->crossing)) latest = later_take;
      if (latest == LONG_MAX) certain = 0;
      add_count(&lists[1], frame->crossing, certain ? latest : LONG_MAX / 4, certain);
    }
  }

  /* The synchronizer leaves reset unlocked, so only falls after the internal release count */
  for (long i = 0; i + 1 < state->input_locks[input].size; i += 2) {
    long change = state->input_locks[input].data[i];
    int value = (int)state->input_locks[input].data[i + 1];
    if (i > 0 && level && !value && change >= state->release - 1) {
      add_count(&lists[3], change, change + INPUT_LOCK_REACH,
                change > state->release + INTERNAL_RELEASE);
    }
    level = value;
  }
}

/* Forwarded readbacks against the readback frames of their input, in order within one origin.
   The ones that never came out are returned, for the READBACK_DROPPED bounds. */
static void match_forwarded_readbacks(const nd_epoch_t *state, const nd_decoder_t *decoder,
                                      const long *order, long count, int input,
                                      const input_state_t *frames, count_list_t *missing) {
  long next = 0;
  char *taken = calloc((size_t)state->inputs[input].size + 1, 1);
  for (long n = 0; n < count; n++) {
    const nd_service_t *service = &decoder->services.data[order[n]];
    unsigned long long key = service->payload & 0x00FFFFFF0000FFFFULL;
    long f;
    if (service->type != ND_BLOCK_READBACK || service->epoch != decoder->epoch ||
        ((service->payload >> 16) & 3) != (unsigned long long)input + 1)
      continue;
    nd_check();
    for (f = next; f < state->inputs[input].size; f++) {
      const nd_input_frame_t *frame = &state->inputs[input].data[f];
      if (frame->crossing > service->chosen_crossing) {
        f = state->inputs[input].size;
        break;
      }
      if (frame->sync != ND_SYNC_CONTROL || (frame->plain >> 56) != ND_BLOCK_READBACK ||
          frames[f].used == 0)
        continue;
      if ((frame->plain & 0x00FFFFFF0000FFFFULL) == key) break;
    }
    if (f >= state->inputs[input].size) {
      nd_error("lane %d crossing %ld: readback 0x%016llx with origin %d matches no readback "
               "frame of input %d after the one before it",
               service->lane, service->crossing, service->payload, input + 1, input);
      continue;
    }
    taken[f] = 1;
    next = f + 1;
    stats->forwarded_readbacks++;
  }
  for (long f = 0; f < state->inputs[input].size; f++) {
    const nd_input_frame_t *frame = &state->inputs[input].data[f];
    if (taken[f] || frames[f].used == 0 || frame->sync != ND_SYNC_CONTROL ||
        (frame->plain >> 56) != ND_BLOCK_READBACK ||
        input_enable_written(state, input, frame->crossing) == 0 ||
        !merging_possible(state, frame->crossing))
      continue;
    add_count(missing, frame->crossing, LONG_MAX / 4, 0);
  }
  free(taken);
}

/*
 * STATUS bits [12:10] (synchronized lock of each input) where the lock held still around the
 * read, and bits [15:13] (forwarding): set while the input is inside a stream that it
 * forwarded, from the arrival of its second payload to that of its last, and clear while no
 * input was ever enabled.
 */
static void check_status_bits(const nd_epoch_t *state, const nd_decoder_t *decoder,
                              const input_state_t *const *views) {
  for (long k = 0; k < state->reads.size; k++) {
    const nd_readback_t *read = &state->reads.data[k];
    if (read->source != 0 || read->address != 0x17 || !read->answered) continue;
    for (int input = 0; input < ND_INPUTS; input++) {
      int lock = input_lock_at(state, input, read->crossing);
      int bit = (int)(read->value >> (10 + input)) & 1;
      int forwarding = (int)(read->value >> (13 + input)) & 1;
      if (lock != 2 && lock == input_lock_at(state, input, read->crossing + 1) &&
          read->crossing > state->release + INTERNAL_RELEASE) {
        nd_check();
        if (bit != lock) {
          nd_error("STATUS read in crossing %ld is 0x%04x, lock %d for input %d, whose lock was %d",
                   read->crossing, read->value, bit, input, lock);
        }
      }
      if (!merging_possible(state, read->crossing)) {
        nd_check();
        if (forwarding) {
          nd_error("STATUS read in crossing %ld shows input %d forwarding with no input ever "
                   "enabled",
                   read->crossing, input);
        }
        continue;
      }
      for (long n = 0; n < decoder->forward_streams.size; n++) {
        const nd_forward_stream_t *stream = &decoder->forward_streams.data[n];
        long first, last, f;
        if (stream->epoch != decoder->epoch || stream->source != input + 1 ||
            stream->input_first < 0 || stream->payloads < 3)
          continue;
        f = next_input_data(state, input, stream->input_first);
        first = f >= 0 ? state->inputs[input].data[f].crossing : LONG_MAX;
        for (last = stream->input_first; f >= 0; f = next_input_data(state, input, f)) {
          if (views[input][f].matched != n) break;
          last = f;
        }
        if (read->crossing <= first || read->crossing >= state->inputs[input].data[last].crossing)
          continue;
        nd_check();
        if (!forwarding) {
          nd_error("STATUS read in crossing %ld shows input %d not forwarding inside its "
                   "forwarded stream %u",
                   read->crossing, input, stream->number);
        }
      }
    }
  }
}

/* What each input received in this epoch, worked out once for the service and merge checks */
static input_state_t *input_view[ND_INPUTS];

static void prepare_inputs(const nd_epoch_t *state, nd_decoder_t *decoder) {
  for (int input = 0; input < ND_INPUTS; input++) {
    input_view[input] = calloc((size_t)state->inputs[input].size + 1, sizeof(input_state_t));
    classify_inputs(state, input, input_view[input]);
    input_enables(state, input, input_view[input]);
    match_forwarded(state, decoder, input, input_view[input]);
    predict_forwarding(state, decoder, input, input_view[input]);
  }
}

static void check_merge(const nd_epoch_t *state, nd_decoder_t *decoder) {
  check_status_bits(state, decoder, (const input_state_t *const *)input_view);
  for (int input = 0; input < ND_INPUTS; input++) {
    input_state_t *frames = input_view[input];
    count_list_t lists[4];
    memset(lists, 0, sizeof(lists));
    check_forwarding(state, decoder, input, frames);
    check_forward_heads(state, decoder, input, frames);
    check_owed_cuts(state, decoder, input, frames);
    require_forwarded(state, decoder, input, frames);
    note_input(state, input, frames);
    input_counts(state, input, frames, lists);
    check_input_counters(state, decoder, input, lists);
    for (long n = 0; n < decoder->forward_streams.size; n++) {
      const nd_forward_stream_t *stream = &decoder->forward_streams.data[n];
      if (stream->epoch != decoder->epoch || stream->source != input + 1) continue;
      stats->forwarded_streams++;
      if (stream->status == ND_STREAM_CUT) stats->cut_streams++;
      stats->forwarded_payloads += stream->payloads;
    }
    for (int kind = 0; kind < 4; kind++) ND_FREE(lists[kind]);
    free(frames);
    input_view[input] = NULL;
  }
}

/* READBACK_DROPPED in monitor frames against the reads that never came back */
static void check_dropped_count(nd_epoch_t *state, nd_decoder_t *decoder, const long *order,
                                long count, const count_list_t *forwarded_missing) {
  for (long n = 0; n < count; n++) {
    const nd_service_t *service = &decoder->services.data[order[n]];
    long low = 0, high = 0;
    long value;
    if (service->type != ND_BLOCK_MONITOR || service->epoch != decoder->epoch ||
        service->crossing >= state->monitor_clear)
      continue;
    if (nd_monitor_index(service->payload) != MON_READBACK_DROPPED) continue;
    value = (long)(service->payload & 0xFFFFFFFFULL);
    for (long d = 0; d < state->reads.size; d++) {
      const nd_readback_t *read = &state->reads.data[d];
      if (read->dropped == 0 || read->crossing > service->crossing) continue;
      high++;
      if (read->dropped > 0 && read->proof < service->chosen_crossing) low++;
    }
    for (long m = 0; m < forwarded_missing->size; m++) {
      if (forwarded_missing->data[m].earliest <= service->crossing) high++;
    }
    nd_check();
    if (value < low || value > high) {
      nd_error("lane %d crossing %ld: READBACK_DROPPED %ld, but %ld to %ld reads had been dropped",
               service->lane, service->crossing, value, low, high);
    }
  }
}

/* Class of a read: 0 for a register, else 1 + core column * 64 + core row */
static int read_class(const nd_epoch_t *state, unsigned source, unsigned address) {
  int core_column, core_row;
  if (source == 1) {
    core_column = (int)(address & 0xFF) * 2 / 8;
    core_row = (int)(address >> 8) / 8;
  } else if (source >= 2 && source <= 4) {
    core_column = (int)(address >> 6) & 0x3F;
    core_row = (int)address & 0x3F;
  } else {
    return 0;
  }
  (void)state;
  return 1 + core_column * 64 + core_row;
}

/* A resync of a core column may have been applied between two crossings: the column was
   disabled, its enable changed, or one of its timeouts may have run into the second bound */
static int resync_possible(const nd_epoch_t *state, const nd_decoder_t *decoder, int column,
                           long from, long to) {
  long resync_reach = nd_resync_reach(state, decoder);
  int level = 1;
  for (long i = 0; i < state->column_changes.size; i++) {
    const nd_column_change_t *change = &state->column_changes.data[i];
    if (change->column != column) continue;
    if (change->crossing < from - COLUMN_REACH) {
      level = change->enable;
    } else if (change->crossing <= to && change->enable != level) {
      return 1;
    }
  }
  if (!level) return 1;
  for (long i = 0; i < decoder->items.size; i++) {
    const nd_item_t *item = &decoder->items.data[i];
    if (item->epoch != state->index || item->kind != ND_ITEM_EVENT) continue;
    if (item->last_crossing + resync_reach < from) continue;
    for (long t = 0; t < item->timeouts.size; t++) {
      if (item->timeouts.data[t] == column) return 1;
    }
  }
  return 0;
}

/* A read of a core may have found the core's readback store full, and been dropped there and
   counted. The store is not seen from outside, so we allow it when at least as many earlier reads
   of that core as the store holds were answered only after the read. */
static int core_store_may_be_full(const nd_epoch_t *state, const nd_decoder_t *decoder,
                                  const long *order, const long *rank, const char *answered,
                                  long d) {
  const nd_readback_t *read = &state->reads.data[d];
  int class = read_class(state, read->source, read->address);
  int waiting = 0;
  for (long j = 0; j < d; j++) {
    const nd_readback_t *earlier = &state->reads.data[j];
    if (!answered[j] || read_class(state, earlier->source, earlier->address) != class) continue;
    if (decoder->services.data[order[rank[j]]].chosen_crossing > read->crossing) waiting++;
  }
  return waiting >= CORE_READBACK_STORE;
}

/* The monitor rotation, in choice order from counter 0 at the reset. The frame that a lane chose
   at its last take is never seen, so a gap is allowed of at most one counter for every lane whose
   last take falls in it. The rotation runs over counters 0 to 20, or 0 to 32 while an input is
   enabled, so after counter 20 either wrap may come once merging was possible. */
static void check_rotation(const nd_epoch_t *state, const nd_decoder_t *decoder,
                           const long *order, long count) {
  int expected = 0;
  long base = -1;
  for (long n = 0; n < count; n++) {
    const nd_service_t *service = &decoder->services.data[order[n]];
    int counter = nd_monitor_index(service->payload);
    int lost = 0, gap;
    int length = merging_possible(state, service->chosen_crossing) ? ND_MONITORS_ALL : ND_MONITORS;
    if (service->type != ND_BLOCK_MONITOR || service->epoch != decoder->epoch ||
        counter >= length)
      continue;
    for (int lane = 0; lane < ND_LANES; lane++) {
      if (decoder->last_take[lane] > base && decoder->last_take[lane] < service->chosen) lost++;
    }
    nd_check();
    gap = (counter - expected + length) % length;
    if (length == ND_MONITORS_ALL && expected <= ND_MONITORS && counter < ND_MONITORS) {
      int short_gap = expected == ND_MONITORS ? counter
                                              : (counter - expected + ND_MONITORS) % ND_MONITORS;
      if (short_gap < gap) gap = short_gap;
    }
    if (gap > lost) {
      nd_error("lane %d crossing %ld: monitor frame of counter %d where counter %d was due, with "
               "%d lanes that may have lost a frame since",
               service->lane, service->crossing, counter, expected, lost);
    } else if (gap > 0) {
      nd_note("lane %d crossing %ld: monitor frame of counter %d, with %d counters from %d on "
              "chosen at a lane's last take",
              service->lane, service->crossing, counter, gap, expected);
    }
    expected = (counter + 1) % length;
    base = service->chosen;
  }
}

/*
 * Lanes that carry data: every lane of the lane count in force, and every lane that an enabled
 * input names. The framer takes a new lane count when it deals the first payload of a stream,
 * which is after the last payload of the stream before was taken and before its own first
 * payload is taken, so between those takes both counts are allowed. An input's lane counts from
 * the first write that names it with its enable set, since the write becomes active at the
 * input's next new-stream payload, which we do not see.
 */
static unsigned data_lanes_possible(const nd_epoch_t *state, const nd_decoder_t *decoder,
                                    long crossing) {
  unsigned lanes = 0, widest = 1;
  long previous_last = state->start;
  int any = 0;
  for (long i = 0; i < decoder->spans.size; i++) {
    const nd_stream_span_t *span = &decoder->spans.data[i];
    const nd_stream_span_t *next = NULL;
    if (span->epoch != state->index) continue;
    if (!any && crossing <= span->first_crossing) lanes |= 1;
    any = 1;
    for (long j = i + 1; j < decoder->spans.size; j++) {
      if (decoder->spans.data[j].epoch == state->index) {
        next = &decoder->spans.data[j];
        break;
      }
    }
    if (crossing >= previous_last && (next == NULL || crossing <= next->first_crossing))
      lanes |= (1u << span->lanes) - 1;
    previous_last = span->last_crossing;
  }
  if (!any) lanes |= 1;
  for (unsigned lane = 0; lane < ND_LANES; lane++) {
    if ((lanes >> lane) & 1) widest = lane + 1;
  }
  lanes = (1u << widest) - 1;
  for (long i = 0; i + 1 < state->merge_writes.size; i += 2) {
    unsigned value = (unsigned)state->merge_writes.data[i + 1];
    if (state->merge_writes.data[i] > crossing) break;
    for (int input = 0; input < ND_INPUTS; input++) {
      if ((value >> (3 * input)) & 1) lanes |= 1u << ((value >> (3 * input + 1)) & 3);
    }
  }
  return lanes;
}

/* A readback entry leaves only on a lane that carries data, so an answer never goes out on a
   lane that may not be connected */
static void check_readback_lane(const nd_epoch_t *state, const nd_decoder_t *decoder,
                                const nd_service_t *service) {
  unsigned lanes = data_lanes_possible(state, decoder, service->chosen_crossing);
  nd_check();
  if (!((lanes >> service->lane) & 1)) {
    stats->readbacks_off_lane++;
    nd_error("lane %d crossing %ld: readback frame 0x%016llx on a lane that carries no data "
             "(data lanes 0x%x when it was chosen in crossing %ld)",
             service->lane, service->crossing, service->payload, lanes,
             service->chosen_crossing);
  }
}

/* Whether a READBACK_DROPPED monitor frame was chosen after a crossing */
static int dropped_frame_after(const nd_decoder_t *decoder, long crossing) {
  for (long n = 0; n < decoder->services.size; n++) {
    const nd_service_t *service = &decoder->services.data[n];
    if (service->epoch == decoder->epoch && service->type == ND_BLOCK_MONITOR &&
        nd_monitor_index(service->payload) == MON_READBACK_DROPPED &&
        service->chosen_crossing > crossing)
      return 1;
  }
  return 0;
}

/* Choice crossing of the first monitor frame of lane 0 chosen after a crossing, -1 for none */
static long queue_emptied_after(const nd_decoder_t *decoder, long crossing) {
  for (long n = 0; n < decoder->services.size; n++) {
    const nd_service_t *service = &decoder->services.data[n];
    if (service->epoch != decoder->epoch || service->lane != 0 ||
        service->type != ND_BLOCK_MONITOR || service->chosen_crossing <= crossing)
      continue;
    return service->chosen_crossing;
  }
  return -1;
}

static long drop_settled(const nd_epoch_t *state, const nd_decoder_t *decoder);

/* Readback and monitor service frames */
static void check_services(nd_epoch_t *state, nd_decoder_t *decoder, int cut) {
  long count = decoder->services.size;
  long *order = malloc((size_t)(count + 1) * sizeof(long));
  long *class_next = calloc(READ_CLASSES, sizeof(long));
  char *answered = calloc((size_t)state->reads.size + 1, 1);
  long *rank = calloc((size_t)state->reads.size + 1, sizeof(long));
  long unanswered = 0, first_unanswered = -1;
  for (long i = 0; i < count; i++) order[i] = i;
  sort_services = decoder->services.data;
  if (count > 1) qsort(order, (size_t)count, sizeof(long), compare_choice);
  check_rotation(state, decoder, order, count);
  for (long n = 0; n < count; n++) {
    const nd_service_t *service = &decoder->services.data[order[n]];
    unsigned long long payload = service->payload;
    /* We sort frames into epochs by the decoder's epoch, not by crossing, because frames taken
       in the crossing of a reset before rst_ni falls belong to the epoch that it ends */
    if (service->epoch != decoder->epoch) continue;
    nd_check();
    if (service->type == ND_BLOCK_MONITOR) {
      int counter = nd_monitor_index(payload);
      if (counter >= ND_MONITORS_ALL || ((payload >> 33) & 0x1FFFF) != 0 ||
          (counter >= ND_MONITORS && !merging_possible(state, service->chosen_crossing))) {
        nd_error("lane %d crossing %ld: monitor frame 0x%016llx with a bad counter index or "
                 "nonzero field",
                 service->lane, service->crossing, payload);
        continue;
      }
      stats->monitor[counter] = (long)(payload & 0xFFFFFFFFULL);
      stats->monitor_seen[counter] = 1;
      continue;
    }
    {
      unsigned source = (unsigned)(payload >> 52) & 0xF;
      unsigned address = (unsigned)(payload >> 32) & 0xFFFFF;
      unsigned data = (unsigned)payload & 0xFFFF;
      int class = read_class(state, source, address);
      long k;
      stats->readbacks++;
      if (source == 0 && address < 256) {
        stats->register_value[address] = data;
        stats->register_seen[address] = 1;
      }
      if (((payload >> 19) & 0x1FFF) != 0) {
        nd_error("lane %d crossing %ld: readback frame 0x%016llx with nonzero bits 31:19",
                 service->lane, service->crossing, payload);
      }
      check_readback_lane(state, decoder, service);
      if (((payload >> 16) & 3) != 0) continue;

      /* Register reads leave in command order, and so do the reads of one core. A skipped
         read was dropped with the queue full, or lost in a resync of its column. */
      long disabled_read = -1;
      for (k = class_next[class]; k < state->reads.size; k++) {
        const nd_readback_t *read = &state->reads.data[k];
        if (read_class(state, read->source, read->address) != class) continue;
        if (read->crossing > service->chosen_crossing) {
          k = state->reads.size;
          break;
        }
        if (read->source != source || read->address != address) continue;
        if (!read->disabled) break;
        if (disabled_read < 0) disabled_read = k;
      }
      if (k == state->reads.size && disabled_read >= 0) {
        nd_error("lane %d crossing %ld: readback source %u address 0x%05x answers the read in "
                 "crossing %ld, which was dropped at its command",
                 service->lane, service->crossing, source, address,
                 state->reads.data[disabled_read].crossing);
        continue;
      }
      if (k == state->reads.size) {
        nd_error("lane %d crossing %ld: readback source %u address 0x%05x data 0x%04x with no "
                 "read waiting",
                 service->lane, service->crossing, source, address, data);
        continue;
      }
      if (source == 0 && address == 0x17) {
        nd_note("STATUS read in crossing %ld: %u table entries held, settling %u, aligned %u",
                state->reads.data[k].crossing, data & 0x3F, (data >> 6) & 1, (data >> 7) & 1);
        nd_check();
        if ((long)(data & 0x3F) < nd_options->status_held_floor) {
          nd_error("STATUS read in crossing %ld shows %u table entries held, the scenario needs "
                   "at least %ld",
                   state->reads.data[k].crossing, data & 0x3F, nd_options->status_held_floor);
        }
      }
      if ((data & state->reads.data[k].mask) != state->reads.data[k].data) {
        nd_error("readback source %u address 0x%05x (read in crossing %ld): data 0x%04x, expected "
                 "0x%04x in bits 0x%04x",
                 source, address, state->reads.data[k].crossing, data, state->reads.data[k].data,
                 state->reads.data[k].mask);
      }
      for (long d = class_next[class]; d < k; d++) {
        nd_readback_t *read = &state->reads.data[d];
        if (read_class(state, read->source, read->address) != class || read->disabled) continue;
        if (class == 0) {
          read->dropped = 1;
          read->proof = read->crossing + REGISTER_READ_REACH;
          if (service->chosen_crossing < read->proof) read->proof = service->chosen_crossing;
        } else {
          /* A read of its core behind it came back, so it was dropped at its store or by a
             resync, and counted before that readback was chosen */
          read->dropped = 1;
          read->proof = service->chosen_crossing;
        }
      }
      answered[k] = 1;
      state->reads.data[k].answered = 1;
      state->reads.data[k].value = data;
      rank[k] = n;
      class_next[class] = k + 1;
    }
  }

  /* Readbacks that left ahead of an earlier matrix read of another core */
  for (long k = 0; k < state->reads.size; k++) {
    int class = read_class(state, state->reads.data[k].source, state->reads.data[k].address);
    if (!answered[k]) continue;
    for (long j = 0; j < k; j++) {
      int earlier = read_class(state, state->reads.data[j].source, state->reads.data[j].address);
      if (!answered[j] || earlier == 0 || earlier == class || rank[j] < rank[k]) continue;
      if (class == 0) {
        stats->register_overtakes++;
      } else {
        stats->core_overtakes++;
      }
      break;
    }
  }

  /* Reads with no readback after them in their class */
  for (long d = 0; d < state->reads.size; d++) {
    nd_readback_t *read = &state->reads.data[d];
    int class = read_class(state, read->source, read->address);
    if (answered[d] || d < class_next[class] || read->disabled) continue;
    read->dropped = 0;
    if (cut) {
      read->dropped = -1;

      /* A reset may cut off only the reads it came close to */
      if (read->source < 2 && read->crossing < state->end - CUT_READ_AGE &&
          (class == 0 || !resync_possible(state, decoder, (class - 1) / 64, read->crossing,
                                          state->end))) {
        nd_check();
        nd_error("read of source %u address 0x%05x in crossing %ld never came back before the "
                 "reset in crossing %ld",
                 read->source, read->address, read->crossing, state->end);
      }
    } else if (class > 0 && resync_possible(state, decoder, (class - 1) / 64, read->crossing,
                                            state->end)) {
      /* A resync counts every readback it drops, by the crossing after which no resync
         can come */
      read->dropped = 1;
      read->proof = drop_settled(state, decoder);
      if (read->proof < read->crossing + CORE_DROP_REACH)
        read->proof = read->crossing + CORE_DROP_REACH;
      nd_note("read of source %u address 0x%05x in crossing %ld not answered, taken as dropped "
              "by a resync of its column and counted by crossing %ld",
              read->source, read->address, read->crossing, read->proof);
    } else if (class > 0 && core_store_may_be_full(state, decoder, order, rank, answered, d)) {
      read->dropped = 1;
      read->proof = read->crossing + CORE_DROP_REACH;
      nd_note("read of source %u address 0x%05x in crossing %ld not answered, taken as dropped "
              "with its core's readback store full",
              read->source, read->address, read->crossing);
    } else if (class == 0 && queue_emptied_after(decoder, read->crossing + REGISTER_READ_REACH) <
                                 0) {
      /* Lane 0 carries data, so while an entry is queued its service frames carry readbacks.
         With no monitor frame chosen there since the read, the entry may still be queued at
         the end of the run, or may have been dropped with the queue full. */
      read->dropped = -1;
      nd_note("read of source %u address 0x%05x in crossing %ld not answered, and the readback "
              "queue may not have drained since",
              read->source, read->address, read->crossing);
    } else if (class == 0 && dropped_frame_after(decoder, read->crossing + REGISTER_READ_REACH)) {
      /* Lane 0 then chose a monitor frame, so the queue was empty and the entry was dropped.
         A READBACK_DROPPED frame after it must show the count, or a silent loss would pass. */
      read->dropped = 1;
      read->proof = read->crossing + REGISTER_READ_REACH;
      nd_note("read of source %u address 0x%05x in crossing %ld not answered, taken as dropped "
              "with the readback queue full, since lane 0 chose a monitor frame in crossing %ld",
              read->source, read->address, read->crossing,
              queue_emptied_after(decoder, read->crossing + REGISTER_READ_REACH));
    } else {
      if (first_unanswered < 0) first_unanswered = d;
      unanswered++;
      nd_note("read of source %u address 0x%05x in crossing %ld not answered", read->source,
              read->address, read->crossing);
    }
  }
  {
    count_list_t missing = {0};
    for (int input = 0; input < ND_INPUTS; input++) {
      match_forwarded_readbacks(state, decoder, order, count, input, input_view[input], &missing);
    }
    check_dropped_count(state, decoder, order, count, &missing);
    ND_FREE(missing);
  }
  nd_check();
  if (unanswered > 0) {
    nd_error("%ld reads never came back (first: source %u address 0x%05x in crossing %ld)",
             unanswered, state->reads.data[first_unanswered].source,
             state->reads.data[first_unanswered].address,
             state->reads.data[first_unanswered].crossing);
  }
  free(order);
  free(class_next);
  free(answered);
  free(rank);
}

/* Per-core stored and lost counters against the slot outcome of every hit */

/* Crossings around a core counter read in which a leading edge may or may not be counted */
enum { CORE_READ_MARGIN = 16 };

/* Source code of core_range for the sum of the stored and lost counters */
enum { CORE_SUM = 5 };

typedef struct {
  long crossing;
  unsigned value;
  int seen;
} core_read_t;

static int group_core(const nd_epoch_t *state, const nd_group_t *group) {
  int region_row = group->region / (state->cols / 2);
  int region_col = group->region % (state->cols / 2);
  return (region_row / 4) * (state->cols / 8) + region_col / 4;
}

static int group_uncertain(const nd_epoch_t *state, const nd_group_t *group) {
  for (int e = 0; e < group->edge_count; e++) {
    if (state->edges.data[group->first_edge + e].uncertain) return 1;
  }
  return 0;
}

/* The range [low, low + span] a counter of one core may read, or the sum of both */
static void core_range(const nd_epoch_t *state, int core, int source, long first, long last,
                       int trust_absent, long *low, long *span) {
  *low = 0;
  *span = 0;
  for (long g = 0; g < state->groups.size; g++) {
    const nd_group_t *group = &state->groups.data[g];
    int sure_stored, sure_lost;
    if (group_core(state, group) != core || group->crossing >= last + CORE_READ_MARGIN) continue;

    /* A tie counts as a whole, at its first group */
    if (trust_absent && group->tie >= 0) {
      const nd_group_t *lead = &state->groups.data[group->tie];
      if (group->tie != g) continue;
      if (lead->tie_last > first - CORE_READ_MARGIN) {
        *span += lead->tie_size;
      } else if (source == CORE_SUM) {
        *low += lead->tie_size;
      } else {
        *low += source == 2 ? lead->tie_stored : lead->tie_size - lead->tie_stored;
      }
      continue;
    }
    if (group->crossing > first - CORE_READ_MARGIN || group_uncertain(state, group)) {
      *span += group->edge_count;
      continue;
    }
    sure_stored = group->status == ND_GROUP_STORED;
    sure_lost = group->status == ND_GROUP_LOST && (group->forced || trust_absent);
    if (source == CORE_SUM || (source == 2 && sure_stored) || (source == 3 && sure_lost)) {
      *low += group->edge_count;
    } else if (!(source == 2 && sure_lost) && !(source == 3 && sure_stored)) {
      *span += group->edge_count;
    }
  }
}

static void check_core_counters(nd_epoch_t *state, int any_timeout) {
  int cores = (state->rows / 8) * (state->cols / 8);
  core_read_t *latest = calloc((size_t)cores * 2 + 2, sizeof(core_read_t));
  int trust_absent = !any_timeout && state->column_changes.size == 0;

  /* Answered reads, as check_services matched them per core */
  for (long k = 0; k < state->reads.size; k++) {
    const nd_readback_t *read = &state->reads.data[k];
    unsigned address = read->address, value = read->value;
    int core;
    long low, span;
    if ((read->source != 2 && read->source != 3) || !read->answered) continue;
    if ((int)(address >> 6) >= state->cols / 8 || (int)(address & 0x3F) >= state->rows / 8) {
      nd_check();
      nd_error("core counter readback for core column %u row %u outside the matrix", address >> 6,
               address & 0x3F);
      continue;
    }
    core = (int)(address & 0x3F) * (state->cols / 8) + (int)(address >> 6);
    core_range(state, core, (int)read->source, read->crossing, read->crossing, trust_absent, &low,
               &span);
    nd_check();
    stats->core_reads++;
    stats->core_read_span += span;
    stats->core_read_low += low;
    if (span == 0) stats->core_reads_exact++;
    if ((long)((value - (unsigned long)low) & 0xFFFF) > span) {
      nd_error("core column %u row %u: %s counter read in crossing %ld is %u, expected %ld to %ld "
               "(mod 65536)",
               address >> 6, address & 0x3F, read->source == 2 ? "stored" : "lost", read->crossing,
               value, low, low + span);
    }
    latest[2 * core + (int)(read->source - 2)].crossing = read->crossing;
    latest[2 * core + (int)(read->source - 2)].value = value;
    latest[2 * core + (int)(read->source - 2)].seen = 1;
  }

  /* Offered hits equal stored plus lost */
  for (int core = 0; core < cores; core++) {
    const core_read_t *stored = &latest[2 * core], *lost = &latest[2 * core + 1];
    long first, last, low, span;
    if (!stored->seen || !lost->seen) continue;
    first = stored->crossing < lost->crossing ? stored->crossing : lost->crossing;
    last = stored->crossing < lost->crossing ? lost->crossing : stored->crossing;
    core_range(state, core, CORE_SUM, first, last, trust_absent, &low, &span);
    nd_check();
    if ((long)((stored->value + lost->value - (unsigned long)low) & 0xFFFF) > span) {
      nd_error("core column %d row %d: stored %u plus lost %u, but %ld to %ld hits were offered",
               core % (state->cols / 8), core / (state->cols / 8), stored->value, lost->value, low,
               low + span);
    }
  }
  free(latest);
}

/* Hits dropped by column resyncs */

/* Crossings from a resync to its count in HITS_DROPPED and the core counters, at most */
enum { DROP_COUNT_REACH = 4 };

/* Every stored hit that misses an event it was owed is counted once, when a resync drops it
   or, after a timeout on its column, when its record comes late. The count is the same as the
   misses unless a dropped slot still had several tags of its run, which count once. A column
   with no timeout token has no late records, so there the misses are all drops. */
typedef struct {
  long *low;      /* per core column: misses surely counted by the end */
  long *high;     /* per core column: every possible miss */
  long *core_high;
  unsigned long long token_columns;
  unsigned long long resync_columns;  /* columns with a timeout token or an enable change */
  unsigned long long enabled_at_end;
  long settled;   /* crossing from which no further count can come */
} drop_bounds_t;

static int group_column(const nd_epoch_t *state, const nd_group_t *group) {
  return (state->edges.data[group->first_edge].pixel % state->cols) / 8;
}

/* Misses of triggers that arrived before a crossing, per core column and per core */
static void count_misses(const nd_epoch_t *state, long before, drop_bounds_t *bounds) {
  int columns = state->cols / 8;
  int cores = columns * (state->rows / 8);
  for (int c = 0; c < columns; c++) bounds->low[c] = bounds->high[c] = 0;
  for (int k = 0; k < cores; k++) bounds->core_high[k] = 0;

  for (long g = 0; g < state->groups.size; g++) {
    const nd_group_t *group = &state->groups.data[g];
    int sure_stored = group->status == ND_GROUP_STORED && !group_uncertain(state, group);
    int column = group_column(state, group);
    long possible = 0, sure = 0;
    if (group->status == ND_GROUP_LOST && group->forced) continue;

    /* A hit missed in a column that is never resynced and never times out is an error of
       its own, not a drop */
    if (!((bounds->resync_columns >> column) & 1)) continue;
    for (int s = 0; s < group->select_count; s++) {
      const nd_trigger_t *trigger = &state->triggers.data[state->selects.data[group->first_select + s]];
      int seen = state->select_seen.data[group->first_select + s];
      if (trigger->arrival >= before || seen == 1) continue;
      possible++;
      if (seen == 0 && sure_stored) sure++;
    }
    bounds->high[column] += possible * group->edge_count;
    bounds->core_high[group_core(state, group)] += possible * group->edge_count;
    if (sure > 0) bounds->low[column] += group->edge_count;
  }
}

static long drop_settled(const nd_epoch_t *state, const nd_decoder_t *decoder) {
  long resync_reach = nd_resync_reach(state, decoder);
  long settled = state->start;
  /* Drops are counted only at resyncs. A column that owes late done markers after the last
     timeout is resynced within the second bound. */
  for (long j = 0; j < state->triggers.size; j++) {
    const nd_trigger_t *trigger = &state->triggers.data[j];
    const nd_item_t *item;
    if (!trigger->accepted || trigger->item < 0) continue;
    item = &decoder->items.data[trigger->item];
    if (item->timeouts.size > 0 && item->last_crossing + resync_reach > settled)
      settled = item->last_crossing + resync_reach;
  }

  /* Resyncs of one write are applied a column at a time, three crossings each */
  {
    unsigned long long level = ~0ULL;
    for (long i = 0; i < state->column_changes.size;) {
      long crossing = state->column_changes.data[i].crossing;
      long changed = 0;
      for (; i < state->column_changes.size && state->column_changes.data[i].crossing == crossing;
           i++) {
        const nd_column_change_t *change = &state->column_changes.data[i];
        if (((level >> change->column) & 1) != (unsigned long long)change->enable) changed++;
        level ^= (((level >> change->column) & 1) ^ (unsigned long long)change->enable) << change->column;
      }
      if (changed && crossing + COLUMN_REACH + 3 * changed > settled)
        settled = crossing + COLUMN_REACH + 3 * changed;
    }
  }

  /* A disabled column drops a selected slot that was still waiting at the edge after its
     decision */
  for (long g = 0; g < state->groups.size; g++) {
    const nd_group_t *group = &state->groups.data[g];
    int latency, window;
    long decided;
    if (group->select_count == 0) continue;
    if (nd_model_column_change_after(state, group_column(state, group), group->crossing + 1,
                                     NULL) == LONG_MAX)
      continue;
    if (nd_model_params_at(state, group->crossing, &latency, &window)) {
      latency = 1000;
      window = 4;
    }
    decided = group->crossing + latency + window - 1 + DECIDE_DELAY + 1;
    if (decided > settled) settled = decided;
  }
  return settled + DROP_COUNT_REACH;
}

static void check_drop_value(const char *what, long crossing, long value, long low, long high) {
  nd_check();
  if (value < low || value > high) {
    nd_error("%s in crossing %ld is %ld, expected %ld to %ld", what, crossing, value, low, high);
  }
}

static void check_drops(nd_epoch_t *state, nd_decoder_t *decoder, int cut) {
  int columns = state->cols / 8;
  int cores = columns * (state->rows / 8);
  drop_bounds_t bounds, early;
  long final_low = 0, final_high = 0, sum_low = 0;
  long final_dropped = -1, final_late = -1, final_dropped_at = 0;
  long core_sum = 0, cores_read = 0;
  long *core_value = calloc((size_t)cores + 1, sizeof(long));
  unsigned holding = 0;
  int holding_known = 0;

  memset(&bounds, 0, sizeof(bounds));
  bounds.low = calloc((size_t)columns + 1, sizeof(long));
  bounds.high = calloc((size_t)columns + 1, sizeof(long));
  bounds.core_high = calloc((size_t)cores + 1, sizeof(long));
  bounds.settled = drop_settled(state, decoder);
  for (long j = 0; j < state->triggers.size; j++) {
    const nd_trigger_t *trigger = &state->triggers.data[j];
    const nd_item_t *item;
    if (!trigger->accepted || trigger->item < 0) continue;
    item = &decoder->items.data[trigger->item];
    for (long t = 0; t < item->timeouts.size; t++)
      bounds.token_columns |= 1ULL << item->timeouts.data[t];
  }
  bounds.enabled_at_end = ~0ULL;
  bounds.resync_columns = bounds.token_columns;
  for (long i = 0; i < state->column_changes.size; i++) {
    const nd_column_change_t *change = &state->column_changes.data[i];
    if (change->enable != (int)((bounds.enabled_at_end >> change->column) & 1))
      bounds.resync_columns |= 1ULL << change->column;
    if (change->enable) {
      bounds.enabled_at_end |= 1ULL << change->column;
    } else {
      bounds.enabled_at_end &= ~(1ULL << change->column);
    }
  }

  /* Once settled, every sure miss has been counted, in a disabled column too */
  count_misses(state, LONG_MAX, &bounds);
  for (int c = 0; c < columns; c++) {
    final_high += bounds.high[c];
    if (cut) continue;
    sum_low += bounds.low[c];
    if (!((bounds.token_columns >> c) & 1)) final_low += bounds.low[c];
  }

  /* HITS_DROPPED in monitor frames */
  for (long n = 0; n < decoder->services.size; n++) {
    const nd_service_t *service = &decoder->services.data[n];
    long value, low = 0, high = 0;
    int counter;
    if (service->type != ND_BLOCK_MONITOR || service->epoch != decoder->epoch ||
        service->chosen_crossing >= state->monitor_clear)
      continue;
    counter = (int)((service->payload >> 51) & 0x1F);
    if (counter != MON_HITS_DROPPED && counter != MON_LATE_DISCARDS) continue;
    value = (long)(service->payload & 0xFFFFFFFFULL);
    if (service->chosen_crossing >= bounds.settled && !cut) {
      if (counter == MON_LATE_DISCARDS) {
        final_late = value;
      } else {
        final_dropped = value;
        final_dropped_at = service->chosen_crossing;
      }
    }
    if (counter != MON_HITS_DROPPED) continue;
    if (service->chosen_crossing >= bounds.settled && !cut) {
      low = final_low;
      high = final_high;
    } else {
      count_misses(state, service->chosen_crossing, &bounds);
      for (int c = 0; c < columns; c++) high += bounds.high[c];
    }
    check_drop_value("HITS_DROPPED in a monitor frame chosen", service->chosen_crossing, value, low,
                     high);
    stats->drop_checks++;
    if (low == high) stats->drop_checks_exact++;
  }

  /* HITS_DROPPED and LATE_DISCARDS register reads */
  for (long k = 0; k < state->reads.size; k++) {
    nd_readback_t *read = &state->reads.data[k];
    unsigned low_half = MONITOR_BASE + 2 * MON_HITS_DROPPED;
    long value, low = 0, high = 0;
    if (read->source != 0 || read->crossing >= state->monitor_clear) continue;
    if (read->address == MONITOR_BASE + 2 * MON_LATE_DISCARDS && read->answered &&
        read->crossing >= bounds.settled && !cut) {
      final_late = (long)read->value;
      continue;
    }
    if (read->address == low_half + 1) {
      if (holding_known) {
        read->data = holding;
        read->mask = 0xFFFF;
      }
      continue;
    }
    if (read->address != low_half) continue;
    if (read->crossing >= bounds.settled && !cut) {
      low = final_low;
      high = final_high;
    } else {
      count_misses(state, read->crossing + COUNTER_READ_REACH, &bounds);
      for (int c = 0; c < columns; c++) high += bounds.high[c];
    }
    holding_known = (low >> 16) == (high >> 16);
    holding = (unsigned)(low >> 16) & 0xFFFF;
    if (!read->answered) continue;
    value = (long)read->value;
    nd_check();
    if (((value - low) & 0xFFFF) > high - low) {
      nd_error("HITS_DROPPED read in crossing %ld is %ld, expected %ld to %ld (mod 65536)",
               read->crossing, value, low, high);
    }
    if (read->crossing >= bounds.settled && !cut && high < 65536) {
      final_dropped = value;
      final_dropped_at = read->crossing;
    }
    stats->drop_checks++;
    if (low == high) stats->drop_checks_exact++;
  }

  /* Drops and late discards together */
  if (nd_options->settled_drops && !cut) {
    nd_check();
    if (final_dropped < 0 || final_late < 0) {
      nd_error("HITS_DROPPED or LATE_DISCARDS was not seen after crossing %ld, when no further "
               "drop could come, which the scenario needs",
               bounds.settled);
    }
  }
  if (final_dropped >= 0 && final_late >= 0) {
    check_drop_value("HITS_DROPPED plus LATE_DISCARDS, both settled, last", final_dropped_at,
                     final_dropped + final_late, sum_low, final_high);
  }

  /* Per-core dropped counters. Where in the column a record was held when the resync came is
     not seen at the ports. Records pass down the chain towards the foot of the column, so a
     core may count a possible miss of its own or of a core above it. */
  count_misses(state, LONG_MAX, &bounds);
  early = bounds;
  early.low = calloc((size_t)columns + 1, sizeof(long));
  early.high = calloc((size_t)columns + 1, sizeof(long));
  early.core_high = calloc((size_t)cores + 1, sizeof(long));
  for (long k = 0; k < state->reads.size; k++) {
    const nd_readback_t *read = &state->reads.data[k];
    int column, row, core;
    long high;
    if (read->source != 4 || !read->answered || read->disabled) continue;
    column = (int)(read->address >> 6);
    row = (int)(read->address & 0x3F);
    if (column >= columns || row >= state->rows / 8) continue;
    core = row * columns + column;
    high = 0;
    if (read->crossing < bounds.settled || cut)
      count_misses(state, read->crossing + COUNTER_READ_REACH, &early);
    for (int above = 0; above <= row; above++) {
      const drop_bounds_t *source = read->crossing >= bounds.settled && !cut ? &bounds : &early;
      high += source->core_high[above * columns + column];
    }
    nd_check();
    stats->drop_core_reads++;
    if (high == 0) stats->drop_core_reads_exact++;
    if ((long)read->value > high && high < 65536) {
      nd_error("core column %d row %d: dropped counter read in crossing %ld is %u, expected 0 "
               "to %ld, the possible misses of the core and the cores above it",
               column, row, read->crossing, read->value, high);
    }
    if (read->crossing >= bounds.settled && !cut) {
      if (!core_value[core]) cores_read++;
      core_value[core] = (long)read->value + 1;
    }
  }
  for (int core = 0; core < cores; core++) {
    if (core_value[core]) core_sum += core_value[core] - 1;
  }
  if (nd_options->settled_drops && !cut) {
    nd_check();
    if (cores_read < cores) {
      nd_error("the dropped counters of %ld of %d cores were read after crossing %ld, when no "
               "further drop could come, and the scenario needs all",
               cores_read, cores, bounds.settled);
    }
  }
  if (cores_read == cores && final_dropped >= 0 && final_high < 65536) {
    nd_check();
    if (core_sum > final_dropped) {
      nd_error("the settled dropped counters of the cores sum to %ld, more than HITS_DROPPED %ld",
               core_sum, final_dropped);
    }
  }
  nd_note("dropped hits: settled from crossing %ld, HITS_DROPPED %ld to %ld, with LATE_DISCARDS "
          "%ld to %ld",
          bounds.settled, final_low, final_high, sum_low, final_high);
  free(core_value);
  free(early.low);
  free(early.high);
  free(early.core_high);
  free(bounds.low);
  free(bounds.high);
  free(bounds.core_high);
}

/* Output modes of events against the OUTPUT_MODE and STREAM_EVENTS writes */

static int mode_matches(const nd_mode_t *mode, unsigned value) {
  unsigned prefix = (value >> 2) & 7, seen_prefix = mode->prefix_table;
  if (prefix >= 6) prefix = 0;
  if (seen_prefix >= 6) seen_prefix = 0;
  return mode->raw_map == (value & 1) && mode->tot_off == ((value >> 1) & 1) &&
         seen_prefix == prefix && mode->bcid_enable == ((value >> 5) & 1) &&
         mode->l1id_enable == ((value >> 6) & 1) && mode->fine_time == ((value >> 9) & 1) &&
         mode->source_field == ((value >> 10) & 1) &&
         nd_mode_lane_count(mode->lanes) == nd_mode_lane_count((value >> 7) & 3);
}

static void check_modes(nd_epoch_t *state, nd_decoder_t *decoder) {
  long writes = state->mode_writes.size / 3;
  const long *write = state->mode_writes.data;
  long floor = -1;  /* write in effect for the last event, -1 for the reset value */
  long stream = -1, stream_events = 0, stream_first = -1, stream_arrival = 0;

  if (writes == 0) return;
  for (long j = 0; j <= state->triggers.size; j++) {
    const nd_trigger_t *trigger = j < state->triggers.size ? &state->triggers.data[j] : NULL;
    const nd_item_t *item = NULL;
    long low = -1, high = -1, match = -2;
    if (trigger && (!trigger->accepted || trigger->item < 0)) continue;
    if (trigger) item = &decoder->items.data[trigger->item];

    /* Events per stream, against the largest value that stream could have sampled */
    if (!item || item->stream != stream) {
      if (stream_first >= 0) {
        long limit = 0;
        const nd_item_t *last = &decoder->items.data[stream_first];
        for (long w = -1; w < writes; w++) {
          long value = w < 0 ? 16 : write[3 * w + 2] & 0xFF;
          if (w >= 0 && write[3 * w] > last->last_crossing) break;
          if (w + 1 < writes && write[3 * (w + 1)] < stream_arrival) continue;
          if (value == 0) value = 1;
          if (value > limit) limit = value;
        }
        nd_check();
        if (stream_events > limit) {
          nd_error("stream %ld holds %ld events, but STREAM_EVENTS was at most %ld", stream,
                   stream_events, limit);
        }
      }
      if (!item) break;
      stream = item->stream;
      stream_events = 0;
      stream_first = trigger->item;
      stream_arrival = trigger->arrival;
    }
    stream_events++;

    /* Writes in effect from the trigger's arrival to the event's last frame */
    for (long w = 0; w < writes; w++) {
      if (write[3 * w] < trigger->arrival) low = w;
      if (write[3 * w] <= item->last_crossing) high = w;
    }
    for (long w = low > floor ? low : floor; w <= high; w++) {
      unsigned value = w < 0 ? 0x0060 : (unsigned)write[3 * w + 1];
      if (mode_matches(&item->mode, value)) {
        match = w;
        break;
      }
    }
    nd_check();
    if (match == -2) {
      nd_error("event tag 0x%02x (trigger crossing %ld): stream header lanes %u raw %u tot_off %u "
               "prefix %u bcid %u l1id %u fine_time %u, which OUTPUT_MODE did not hold from the "
               "trigger to the event, after the modes of the event before",
               item->ext_tag, trigger->crossing, item->mode.lanes, item->mode.raw_map,
               item->mode.tot_off, item->mode.prefix_table, item->mode.bcid_enable,
               item->mode.l1id_enable, item->mode.fine_time);
    } else {
      floor = match;
      stats->mode_checks++;
      unsigned lanes = nd_mode_lane_count(item->mode.lanes);
      stats->modes_seen |= 1UL << (lanes == 4 ? 2 : lanes - 1);
      stats->modes_seen |= 1UL << (3 + item->mode.raw_map);
      stats->modes_seen |= 1UL << (5 + item->mode.tot_off);
      stats->modes_seen |= 1UL << (7 + item->mode.prefix_table);
      stats->modes_seen |= (unsigned long)item->mode.fine_time << 15;
    }
  }
}

void nd_scoreboard_epoch(nd_epoch_t *state, nd_decoder_t *decoder, int cut) {
  long first = decoder->items.size, last = decoder->items.size;
  int any_timeout = 0;

  for (long i = 0; i < decoder->items.size; i++) {
    nd_item_t *item = &decoder->items.data[i];
    if (item->epoch != state->index) continue;
    if (first == decoder->items.size) first = i;
    last = i + 1;
    if (item->hits.size > 1) qsort(item->hits.data, (size_t)item->hits.size, sizeof(nd_hit_t), compare_hit);
    if (item->kind == ND_ITEM_EVENT && item->timeouts.size > 0) any_timeout = 1;
  }

  nd_model_edges(state);
  nd_model_self_triggers(state);
  match_items(state, decoder, first, last, cut);
  check_drain_bounds(state);
  check_rejections(state, decoder, any_timeout);

  /* Latency and window again, now that every apply is bounded. A trigger that
     may have met an apply keeps the values of the last write before it. */
  for (long j = 0; j < state->triggers.size; j++) {
    nd_trigger_t *trigger = &state->triggers.data[j];
    int latency, window;
    if (trigger->self) continue;
    if (nd_model_params_at(state, trigger->arrival, &latency, &window)) {
      for (long s = 0; s < state->settles.size; s++) {
        if (state->settles.data[s].write >= trigger->arrival) break;
        latency = state->settles.data[s].latency;
        window = state->settles.data[s].window;
      }
    }
    trigger->latency = latency;
    trigger->window = window;
  }
  nd_model_groups(state, decoder);
  prepare_inputs(state, decoder);
  check_events(state, decoder);
  if (!cut && !any_timeout && state->column_changes.size == 0) check_pixel_counts(state, decoder);
  check_injections(state);
  predict_hit_counters(state);
  predict_core_counters(state);
  predict_column_counters(state, decoder, cut);
  require_exact_counters(state);
  check_services(state, decoder, cut);
  check_service_positions(state, decoder);
  check_layout_bits(state, decoder);
  check_first_frames(decoder);
  check_pace(state, decoder);
  check_trigger_counters(state, decoder, any_timeout);
  nd_check_drop_balance(state, decoder, cut);
  check_core_counters(state, any_timeout);
  check_drops(state, decoder, cut);
  check_modes(state, decoder);
  check_merge(state, decoder);
}

void nd_scoreboard_stats(FILE *out) {
  long count = stats->latency.size;
  fprintf(out, "hits offered           %ld\n", stats->hits_offered);
  fprintf(out, "hits stored            %ld\n", stats->hits_stored);
  fprintf(out, "hits lost              %ld (%.3f %%)\n", stats->hits_lost,
          stats->hits_offered ? 100.0 * (double)stats->hits_lost / (double)stats->hits_offered : 0.0);
  fprintf(out, "hits never selected    %ld (slot outcome not observable)\n", stats->hits_unknown);
  fprintf(out, "events                 %ld\n", stats->events);
  fprintf(out, "markers                %ld for %ld rejected triggers\n", stats->markers,
          stats->rejected);
  fprintf(out, "column timeout tokens  %ld\n", stats->timeouts);
  fprintf(out, "hits expected          %ld required, %ld possibly lost, %ld optional, %ld lost, "
          "%ld after a disable\n",
          stats->expected_kind[HIT_REQUIRED], stats->expected_kind[HIT_MAY_BE_LOST],
          stats->expected_kind[HIT_OPTIONAL], stats->expected_kind[HIT_FULL_REGION],
          stats->expected_kind[HIT_COLUMN_OFF]);
  if (stats->tree_records > 0) {
    fprintf(out, "tree map bits          %ld for %ld records, %.1f %% of raw maps\n",
            stats->tree_bits, stats->tree_records,
            100.0 * (double)stats->tree_bits / (16.0 * (double)stats->tree_records));
  }
  if (stats->fine_compared > 0) {
    fprintf(out, "fine fields compared   %ld hits, %ld of them with a value, %ld bits\n",
            stats->fine_compared, stats->fine_values, stats->fine_bits);
  }
  if (stats->records > 0) {
    fprintf(out, "address bits a record  %.2f\n",
            (double)stats->address_bits / (double)stats->records);
  }
  if (count > 0) {
    long *sorted = malloc((size_t)count * sizeof(long));
    memcpy(sorted, stats->latency.data, (size_t)count * sizeof(long));
    qsort(sorted, (size_t)count, sizeof(long), compare_long);
    fprintf(out, "event latency          median %ld, 99 %% %ld, max %ld crossings\n",
            sorted[count / 2], sorted[(count * 99) / 100 < count ? (count * 99) / 100 : count - 1],
            sorted[count - 1]);
    free(sorted);
  }
  if (stats->arrival_latency.size > 0) {
    long total = stats->arrival_latency.size;
    long *sorted = malloc((size_t)total * sizeof(long));
    long bins[21] = {0};
    memcpy(sorted, stats->arrival_latency.data, (size_t)total * sizeof(long));
    qsort(sorted, (size_t)total, sizeof(long), compare_long);
    fprintf(out, "arrival to last frame  median %ld, 99 %% %ld, max %ld crossings of %ld events\n",
            sorted[total / 2], sorted[(total * 99) / 100 < total ? (total * 99) / 100 : total - 1],
            sorted[total - 1], total);

    /* Histogram in microseconds (40 crossings), the last bin open */
    for (long i = 0; i < total; i++) {
      long bin = sorted[i] / 40;
      bins[bin < 20 ? bin : 20]++;
    }
    for (int b = 0; b < 21; b++) {
      if (bins[b]) fprintf(out, "arrival latency %2d us%s %ld\n", b, b == 20 ? "+" : " ", bins[b]);
    }
    free(sorted);
  }
  fprintf(out, "readback frames        %ld, %ld of them on lanes without data\n", stats->readbacks,
          stats->readbacks_off_lane);
  fprintf(out, "hit counter reads      %ld compared exactly\n", stats->hit_counter_reads);
  fprintf(out, "core counter reads     %ld compared exactly\n", stats->core_counter_reads);
  fprintf(out, "timeout, resync reads  %ld compared exactly\n", stats->column_counter_reads);
  fprintf(out, "readbacks ahead of an earlier matrix read  %ld register, %ld of another core\n",
          stats->register_overtakes, stats->core_overtakes);
  fprintf(out, "trigger counters       %ld reads and %ld monitor frames, %ld of them exact\n",
          stats->trigger_counter_reads, stats->trigger_counter_frames, stats->trigger_counter_exact);
  fprintf(out, "analog pulses timed    %ld\n", stats->injections_timed);
  fprintf(out, "core counter ranges    %ld reads, %ld of them exact\n", stats->core_reads,
          stats->core_reads_exact);
  fprintf(out, "HITS_DROPPED values    %ld checked, %ld of them exact\n", stats->drop_checks,
          stats->drop_checks_exact);
  fprintf(out, "core dropped reads     %ld checked, %ld of them exact\n", stats->drop_core_reads,
          stats->drop_core_reads_exact);
  if (stats->core_reads > 0)
    fprintf(out, "core counter bounds    %ld hits known, %ld either way\n", stats->core_read_low,
            stats->core_read_span);
  if (stats->mode_checks > 0) {
    fprintf(out, "event modes checked    %ld against OUTPUT_MODE writes\n", stats->mode_checks);
    fprintf(out, "event modes seen      ");
    for (int lanes = 0; lanes < 3; lanes++)
      if ((stats->modes_seen >> lanes) & 1) fprintf(out, " %d-lane", 1 << lanes);
    if ((stats->modes_seen >> 3) & 1) fprintf(out, " tree");
    if ((stats->modes_seen >> 4) & 1) fprintf(out, " raw");
    if ((stats->modes_seen >> 5) & 1) fprintf(out, " tot-on");
    if ((stats->modes_seen >> 6) & 1) fprintf(out, " tot-off");
    for (int table = 0; table < 8; table++)
      if ((stats->modes_seen >> (7 + table)) & 1) fprintf(out, " prefix-%d", table);
    if ((stats->modes_seen >> 15) & 1) fprintf(out, " fine-time");
    fprintf(out, "\n");
  }
  if (stats->forwarded_streams > 0 || stats->merge_counter_checks > 0) {
    fprintf(out, "forwarded streams      %ld (%ld cut), %ld payloads, %ld readbacks\n",
            stats->forwarded_streams, stats->cut_streams, stats->forwarded_payloads,
            stats->forwarded_readbacks);
    fprintf(out, "input counters         %ld checked, %ld of them exact\n",
            stats->merge_counter_checks, stats->merge_counter_exact);
    fprintf(out, "input data payloads    %ld predicted, %ld of them exactly\n",
            stats->forward_predictions, stats->forward_predictions_exact);
    fprintf(out, "cut frames owed        %ld after ended streams\n", stats->owed_cuts);
    fprintf(out, "forward FIFO heads     %ld timed against the lane's choices\n",
            stats->forward_heads);
  }
  for (int k = 0; k < ND_MONITORS_ALL; k++) {
    if (stats->monitor_seen[k]) fprintf(out, "monitor %-2d last value %ld\n", k, stats->monitor[k]);
  }
  for (int k = 0; k < ND_MONITORS_ALL; k++) {
    unsigned low = MONITOR_BASE + 2 * (unsigned)k;
    if (stats->register_seen[low] && stats->register_seen[low + 1]) {
      fprintf(out, "counter %-2d read %lu\n", k,
              (unsigned long)stats->register_value[low] | (unsigned long)stats->register_value[low + 1] << 16);
    }
  }
}

nd_stats_t *nd_scoreboard_new(void) { return calloc(1, sizeof(nd_stats_t)); }

void nd_scoreboard_delete(nd_stats_t *figures) {
  if (figures == NULL) return;
  ND_FREE(figures->latency);
  ND_FREE(figures->arrival_latency);
  free(figures);
}

void nd_scoreboard_select(nd_stats_t *figures) { stats = figures; }

/* Counters the scenario must have moved, from the last monitor frame of each */
void nd_scoreboard_final(void) {
  if (nd_options->overtake_floor > 0) {
    nd_check();
    if (stats->register_overtakes < nd_options->overtake_floor ||
        stats->core_overtakes < nd_options->overtake_floor) {
      nd_error("%ld register and %ld matrix readbacks left ahead of an earlier matrix read of "
               "another core, the scenario expects at least %ld of each",
               stats->register_overtakes, stats->core_overtakes, nd_options->overtake_floor);
    }
  }
  for (int k = 0; k < ND_MONITORS_ALL; k++) {
    if (nd_options->counter_floor[k] <= 0) continue;
    nd_check();
    if (!stats->monitor_seen[k]) {
      nd_error("monitor counter %d was never seen in a service frame", k);
    } else if (stats->monitor[k] < nd_options->counter_floor[k]) {
      nd_error("monitor counter %d ends at %ld, the scenario expects at least %ld", k,
               stats->monitor[k], nd_options->counter_floor[k]);
    }
  }
}
