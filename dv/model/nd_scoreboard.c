/* Scoreboard: decoded items against the model's triggers, hits and registers */

#include <limits.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "nd_model_priv.h"

enum { TABLE_ENTRIES = 32, SETTLE_CROSSINGS = 1024, RESYNC_REACH = 40 };
enum { MONITOR_BASE = 0x40, MON_HITS_LOST = 5, MON_HITS_STORED = 18 };

/* Crossings around a counter read in which a leading edge may or may not be counted */
enum { COUNT_MARGIN = 64 };

/* Figures over the whole run */
static struct {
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
  long monitor[ND_MONITORS];
  int monitor_seen[ND_MONITORS];
  long readbacks;
  long hit_counter_reads;
  ND_VEC(long) arrival_latency;
  unsigned register_value[128];
  int register_seen[128];
} stats;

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

/* Triggers against events and markers, in order */
static void match_items(nd_epoch_t *state, nd_decoder_t *decoder, long first, long last, int cut) {
  long t = 0;
  long count = state->triggers.size;
  int self_offset = -1;
  long bcid_offset = -1;

  for (long i = first; i < last; i++) {
    nd_item_t *item = &decoder->items.data[i];
    if (item->kind == ND_ITEM_MARKER) {
      nd_check();
      if (t >= count) {
        nd_error("item %ld: marker L1ID %u count %u, but every trigger is accounted for", i - first,
                 item->first_l1id, item->count);
        continue;
      }
      if (item->first_l1id != state->triggers.data[t].l1id) {
        nd_error("item %ld: marker first L1ID %u, expected %u (trigger at crossing %ld)", i - first,
                 item->first_l1id, state->triggers.data[t].l1id, state->triggers.data[t].crossing);
      }
      for (unsigned c = 0; c < item->count && t < count; c++, t++) {
        state->triggers.data[t].accepted = 0;
        state->triggers.data[t].item = i;
        stats.rejected++;
      }
      stats.markers++;
      continue;
    }

    /* Event: find its trigger, allowing a few unexplained ones to be skipped */
    {
      long found = -1;
      for (long j = t; j < count && j < t + 64; j++) {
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
        continue;
      }
      if (found > t) {
        nd_error("triggers %ld to %ld (first at crossing %ld, tag 0x%02x) have neither event nor "
                 "marker",
                 t, found - 1, state->triggers.data[t].crossing, state->triggers.data[t].ext_tag);
      }
      t = found;
    }
    {
      nd_trigger_t *trigger = &state->triggers.data[t];
      trigger->accepted = 1;
      trigger->item = i;
      stats.events++;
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
        } else {
          if (bcid_offset < 0) bcid_offset = (long)((item->bcid - (unsigned long)trigger->crossing) & 0xFFF);
          expected = (unsigned)((trigger->crossing + bcid_offset) & 0xFFF);
        }
        if (item->bcid != expected) {
          nd_error("item %ld: event tag 0x%02x BCID 0x%03x, expected 0x%03x (crossing %ld)", i - first,
                   item->ext_tag, item->bcid, expected, trigger->crossing);
        }
      }
      ND_PUSH(stats.latency, item->last_crossing - trigger->crossing);
      ND_PUSH(stats.arrival_latency, item->last_crossing - trigger->arrival);
      t++;
    }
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

/* Settling bounds and the plausibility of every rejection */
static void check_rejections(nd_epoch_t *state, nd_decoder_t *decoder, int any_timeout) {
  for (long s = 0; s < state->settles.size; s++) {
    nd_settle_t *settle = &state->settles.data[s];
    long latest = settle->write;
    for (long j = 0; j < state->triggers.size; j++) {
      nd_trigger_t *trigger = &state->triggers.data[j];
      if (trigger->arrival > settle->write || !trigger->accepted) continue;
      if (decoder->items.data[trigger->item].last_crossing > latest) {
        latest = decoder->items.data[trigger->item].last_crossing;
      }
    }
    settle->apply_low = settle->write;
    settle->apply_high = any_timeout ? LONG_MAX / 4 : latest + 2;
  }

  for (long j = 0; j < state->triggers.size; j++) {
    nd_trigger_t *trigger = &state->triggers.data[j];
    int settling_possible = 0, settling_certain = 0;
    if (trigger->item < 0) continue;
    for (long s = 0; s < state->settles.size; s++) {
      const nd_settle_t *settle = &state->settles.data[s];
      if (trigger->arrival > settle->write && trigger->arrival <= settle->write + SETTLE_CROSSINGS)
        settling_certain = 1;
      if (trigger->arrival > settle->write &&
          trigger->arrival <= settle->apply_high + SETTLE_CROSSINGS + 2)
        settling_possible = 1;
    }
    nd_check();
    if (trigger->accepted) {
      if (settling_certain) {
        nd_error("trigger at crossing %ld (tag 0x%02x) accepted while settling", trigger->crossing,
                 trigger->ext_tag);
      }
      continue;
    }
    if (settling_possible || any_timeout) continue;
    {
      long held = 0;
      for (long k = 0; k < j; k++) {
        const nd_trigger_t *earlier = &state->triggers.data[k];
        if (earlier->accepted && decoder->items.data[earlier->item].last_crossing >= trigger->arrival)
          held++;
      }
      if (held < TABLE_ENTRIES) {
        nd_error("trigger at crossing %ld (L1ID %u) rejected, but at most %ld table entries were "
                 "held and no settling was in progress",
                 trigger->crossing, trigger->l1id, held);
      }
    }
  }
}

/* Hits of one event */

typedef struct {
  int row, col, tot;
  int optional;
  int used;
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

static void compare_event(const nd_epoch_t *state, long event_index, const nd_trigger_t *trigger,
                          const nd_item_t *item, expected_hit_t *expected, long count,
                          unsigned long long relaxed_columns) {
  unsigned char *used = calloc((size_t)item->hits.size + 1, 1);
  int tot_off = item->mode.tot_off;
  if (count > 1) qsort(expected, (size_t)count, sizeof(expected_hit_t), compare_expected);

  /* Required hits with their ToT, then optional ones by position, then forbidden */
  for (int pass = 0; pass < 3; pass++) {
    for (long e = 0; e < count; e++) {
      expected_hit_t *hit = &expected[e];
      long k;
      if (hit->optional != pass) continue;
      nd_check();
      for (k = find_hit(item, hit->row, hit->col);
           k < item->hits.size && item->hits.data[k].row == hit->row && item->hits.data[k].col == hit->col;
           k++) {
        if (used[k]) continue;
        if (pass == 0 && !tot_off && item->hits.data[k].tot != hit->tot) continue;
        used[k] = 1;
        hit->used = 1;
        break;
      }
      if (hit->used && pass == 2) {
        nd_error("event %ld (tag 0x%02x, trigger crossing %ld): hit row %d col %d seen, but its "
                 "region had all eight slots occupied",
                 event_index, item->ext_tag, trigger->crossing, hit->row, hit->col);
      }
      if (!hit->used && pass == 0) {
        int column = hit->col / 8;
        int timed_out = 0;
        for (long t = 0; t < item->timeouts.size; t++) {
          if (item->timeouts.data[t] <= column && item->timeouts.data[t] == column) timed_out = 1;
        }
        if (!timed_out && !((relaxed_columns >> column) & 1)) {
          long k2 = find_hit(item, hit->row, hit->col);
          if (k2 < item->hits.size && item->hits.data[k2].row == hit->row &&
              item->hits.data[k2].col == hit->col) {
            nd_error("event %ld (tag 0x%02x, trigger crossing %ld): hit row %d col %d expected "
                     "ToT %d, seen ToT %d",
                     event_index, item->ext_tag, trigger->crossing, hit->row, hit->col, hit->tot,
                     item->hits.data[k2].tot);
            used[k2] = 1;
          } else {
            nd_error("event %ld (tag 0x%02x, trigger crossing %ld): hit row %d col %d ToT %d "
                     "missing",
                     event_index, item->ext_tag, trigger->crossing, hit->row, hit->col, hit->tot);
          }
        }
      }
    }
  }
  for (long k = 0; k < item->hits.size; k++) {
    nd_check();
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

static void check_events(nd_epoch_t *state, nd_decoder_t *decoder) {
  long triggers = state->triggers.size;
  long *first = calloc((size_t)triggers + 1, sizeof(long));
  long *fill = calloc((size_t)triggers + 1, sizeof(long));
  expected_hit_t *expected;
  long total = 0;
  unsigned long long recent_timeouts[RESYNC_REACH];
  long event_number = 0;

  memset(recent_timeouts, 0, sizeof(recent_timeouts));
  for (long g = 0; g < state->groups.size; g++) {
    const nd_group_t *group = &state->groups.data[g];
    if (group->status == ND_GROUP_STORED) stats.hits_stored += group->edge_count;
    if (group->status == ND_GROUP_LOST) stats.hits_lost += group->edge_count;
    if (group->status == ND_GROUP_UNKNOWN) stats.hits_unknown += group->edge_count;
    for (int s = 0; s < group->select_count; s++) {
      first[state->selects.data[group->first_select + s]] += group->edge_count;
    }
  }
  stats.hits_offered += state->edges.size;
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
        hit->optional = group->status == ND_GROUP_LOST ? (group->forced ? 2 : 1)
                        : edge->uncertain             ? 1
                                                      : 0;
      }
    }
  }

  for (long j = 0; j < triggers; j++) {
    const nd_trigger_t *trigger = &state->triggers.data[j];
    const nd_item_t *item;
    unsigned long long relaxed = 0;
    if (!trigger->accepted || trigger->item < 0) continue;
    item = &decoder->items.data[trigger->item];
    for (int r = 0; r < RESYNC_REACH; r++) relaxed |= recent_timeouts[r];
    if (item->mode.tot_off) {
      for (long e = 0; e < fill[j]; e++) expected[first[j] + e].tot = -1;
    }
    compare_event(state, event_number, trigger, item, &expected[first[j]], fill[j], relaxed);
    {
      unsigned long long columns = 0;
      for (long t = 0; t < item->timeouts.size; t++) columns |= 1ULL << item->timeouts.data[t];
      recent_timeouts[event_number % RESYNC_REACH] = columns;
      stats.timeouts += item->timeouts.size;
    }
    stats.records += item->records;
    stats.address_bits += item->address_bits;
    if (!item->mode.raw_map) {
      stats.tree_records += item->records;
      stats.tree_bits += item->map_bits;
    }
    event_number++;
  }
  free(expected);
  free(first);
  free(fill);
}

/* Analog injections seen against expected */
static int compare_injection(const void *a, const void *b) {
  const nd_injection_t *x = a, *y = b;
  if (x->crossing != y->crossing) return x->crossing < y->crossing ? -1 : 1;
  return x->pixel - y->pixel;
}

static void check_injections(nd_epoch_t *state) {
  long e = 0, s = 0;
  nd_injection_t *expected = state->injections_expected.data;
  nd_injection_t *seen = state->injections_seen.data;
  long expected_count = state->injections_expected.size, seen_count = state->injections_seen.size;
  if (expected_count > 1) qsort(expected, (size_t)expected_count, sizeof(nd_injection_t), compare_injection);
  if (seen_count > 1) qsort(seen, (size_t)seen_count, sizeof(nd_injection_t), compare_injection);
  while (e < expected_count || s < seen_count) {
    int order = e >= expected_count ? 1 : s >= seen_count ? -1 : compare_injection(&expected[e], &seen[s]);
    nd_check();
    if (order == 0) {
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
        stats.hit_counter_reads++;
      }
    }
  }
}

/* Readback and monitor service frames */
static void check_services(nd_epoch_t *state, nd_decoder_t *decoder, int cut) {
  long next = 0;
  for (long i = 0; i < decoder->services.size; i++) {
    const nd_service_t *service = &decoder->services.data[i];
    unsigned long long payload = service->payload;
    if (service->crossing < state->start || service->crossing >= state->end) continue;
    nd_check();
    if (service->type == ND_BLOCK_MONITOR) {
      int counter = (int)((payload >> 51) & 0x1F);
      if (counter >= ND_MONITORS || ((payload >> 32) & 0x7FFFF) != 0) {
        nd_error("lane %d crossing %ld: monitor frame 0x%016llx with a bad counter index or "
                 "nonzero field",
                 service->lane, service->crossing, payload);
        continue;
      }
      stats.monitor[counter] = (long)(payload & 0xFFFFFFFFULL);
      stats.monitor_seen[counter] = 1;
      continue;
    }
    {
      unsigned source = (unsigned)(payload >> 52) & 0xF;
      unsigned address = (unsigned)(payload >> 32) & 0xFFFFF;
      unsigned data = (unsigned)payload & 0xFFFF;
      long k;
      stats.readbacks++;
      if (source == 0 && address < 128) {
        stats.register_value[address] = data;
        stats.register_seen[address] = 1;
      }
      if (((payload >> 16) & 0xFFFF) != 0) {
        nd_error("lane %d crossing %ld: readback frame 0x%016llx with nonzero bits 31:16",
                 service->lane, service->crossing, payload);
      }
      /* Entries leave in order; a skipped one was dropped with the queue full */
      for (k = next; k < state->reads.size; k++) {
        const nd_readback_t *read = &state->reads.data[k];
        if (read->source == source && read->address == address) break;
      }
      if (k == state->reads.size) {
        nd_error("lane %d crossing %ld: readback source %u address 0x%05x with no read waiting",
                 service->lane, service->crossing, source, address);
        continue;
      }
      if ((data & state->reads.data[k].mask) != state->reads.data[k].data) {
        nd_error("readback source %u address 0x%05x (read in crossing %ld): data 0x%04x, expected "
                 "0x%04x in bits 0x%04x",
                 source, address, state->reads.data[k].crossing, data, state->reads.data[k].data,
                 state->reads.data[k].mask);
      }
      next = k + 1;
    }
  }
  if (!cut && next < state->reads.size) {
    nd_error("%ld register reads never came back (first: source %u address 0x%05x)",
             state->reads.size - next, state->reads.data[next].source,
             state->reads.data[next].address);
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
  check_rejections(state, decoder, any_timeout);
  nd_model_groups(state, decoder);
  check_events(state, decoder);
  check_injections(state);
  predict_hit_counters(state);
  check_services(state, decoder, cut);
}

void nd_scoreboard_stats(FILE *out) {
  long count = stats.latency.size;
  fprintf(out, "hits offered           %ld\n", stats.hits_offered);
  fprintf(out, "hits stored            %ld\n", stats.hits_stored);
  fprintf(out, "hits lost              %ld (%.3f %%)\n", stats.hits_lost,
          stats.hits_offered ? 100.0 * (double)stats.hits_lost / (double)stats.hits_offered : 0.0);
  fprintf(out, "hits never selected    %ld (slot outcome not observable)\n", stats.hits_unknown);
  fprintf(out, "events                 %ld\n", stats.events);
  fprintf(out, "markers                %ld for %ld rejected triggers\n", stats.markers,
          stats.rejected);
  fprintf(out, "column timeout tokens  %ld\n", stats.timeouts);
  if (stats.tree_records > 0) {
    fprintf(out, "tree map bits          %ld for %ld records, %.1f %% of raw maps\n",
            stats.tree_bits, stats.tree_records,
            100.0 * (double)stats.tree_bits / (16.0 * (double)stats.tree_records));
  }
  if (stats.records > 0) {
    fprintf(out, "address bits a record  %.2f\n",
            (double)stats.address_bits / (double)stats.records);
  }
  if (count > 0) {
    long *sorted = malloc((size_t)count * sizeof(long));
    memcpy(sorted, stats.latency.data, (size_t)count * sizeof(long));
    qsort(sorted, (size_t)count, sizeof(long), compare_long);
    fprintf(out, "event latency          median %ld, 99 %% %ld, max %ld crossings\n",
            sorted[count / 2], sorted[(count * 99) / 100 < count ? (count * 99) / 100 : count - 1],
            sorted[count - 1]);
    free(sorted);
  }
  if (stats.arrival_latency.size > 0) {
    long total = stats.arrival_latency.size;
    long *sorted = malloc((size_t)total * sizeof(long));
    long bins[21] = {0};
    memcpy(sorted, stats.arrival_latency.data, (size_t)total * sizeof(long));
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
  fprintf(out, "readback frames        %ld\n", stats.readbacks);
  fprintf(out, "hit counter reads      %ld compared exactly\n", stats.hit_counter_reads);
  for (int k = 0; k < ND_MONITORS; k++) {
    if (stats.monitor_seen[k]) fprintf(out, "monitor %-2d last value %ld\n", k, stats.monitor[k]);
  }
  for (int k = 0; k < ND_MONITORS; k++) {
    unsigned low = MONITOR_BASE + 2 * (unsigned)k;
    if (stats.register_seen[low] && stats.register_seen[low + 1]) {
      fprintf(out, "counter %-2d read %lu\n", k,
              (unsigned long)stats.register_value[low] | (unsigned long)stats.register_value[low + 1] << 16);
    }
  }
}
