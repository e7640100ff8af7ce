/* Resync reach of the owed bound, and hits missing from their events against the discard and
   drop counters */

#include <limits.h>

#include "nd_model_priv.h"

enum {
  BALANCE_MONITOR_BASE = 0x40,
  BALANCE_LATE_DISCARDS = 17,
  BALANCE_HITS_DROPPED = 20,
  /* Crossings after the last event left before the counters are taken as settled */
  BALANCE_SETTLE = 32,
  BALANCE_RESYNC_BOUND = 0x08,
  BALANCE_APPLY_MARGIN = 32,
  BALANCE_WRITE_REACH = 16
};

long nd_resync_reach(const nd_epoch_t *state, const nd_decoder_t *decoder) {
  long reach = (long)state->registers[BALANCE_RESYNC_BOUND] * 64 / 12 + BALANCE_APPLY_MARGIN;
  if (state->bound_off_from == LONG_MAX) return reach;

  /* A bound of 65535 never marks a column, so timeouts after it cannot lead to a resync */
  for (long j = 0; j < state->triggers.size; j++) {
    const nd_trigger_t *trigger = &state->triggers.data[j];
    if (!trigger->accepted || trigger->item < 0) continue;
    if (decoder->items.data[trigger->item].timeouts.size == 0) continue;
    if (trigger->arrival < state->bound_off_from + BALANCE_WRITE_REACH) return reach;
  }
  return 0;
}

static int event_has_pixel(const nd_item_t *item, int row, int col) {
  for (long k = 0; k < item->hits.size; k++) {
    if (item->hits.data[k].row == row && item->hits.data[k].col == col) return 1;
  }
  return 0;
}

/* Last answered value of a monitor counter, both halves, read after a crossing */
static long last_counter_read(const nd_epoch_t *state, int counter, long after, long *crossing) {
  unsigned low_address = BALANCE_MONITOR_BASE + 2 * (unsigned)counter;
  long value = -1;
  for (long k = 0; k + 1 < state->reads.size; k++) {
    const nd_readback_t *low = &state->reads.data[k], *high = &state->reads.data[k + 1];
    if (low->source != 0 || low->address != low_address || low->crossing <= after) continue;
    if (high->source != 0 || high->address != low_address + 1) continue;
    if (!low->answered || !high->answered) continue;
    value = (long)low->value | (long)high->value << 16;
    *crossing = low->crossing;
  }
  return value;
}

/*
 * With a window of one crossing every stored hit is owed to at most one event.
 * Such a hit is then sent in that event, discarded late after a timeout
 * (LATE_DISCARDS), or dropped by a resync (HITS_DROPPED), so the two counters
 * add up to the owed hits missing from the events. A hit owed to several
 * events breaks the sum, because a dropped slot counts once for all its tags,
 * and so does a slot whose outcome the model cannot fix.
 */
void nd_check_drop_balance(const nd_epoch_t *state, const nd_decoder_t *decoder, int cut) {
  long owed = 0, seen = 0, last_event = LONG_MIN;
  long late, dropped, late_crossing = 0, dropped_crossing = 0;
  const char *reason = NULL;

  if (!nd_options->drop_balance) return;
  nd_check();
  if (cut) {
    nd_error("drop balance: the run was cut by a reset, so the counters cannot be balanced");
    return;
  }

  for (long j = 0; j < state->triggers.size; j++) {
    const nd_trigger_t *trigger = &state->triggers.data[j];
    if (!trigger->accepted) continue;
    if (trigger->item < 0) {
      reason = "an accepted trigger has no event";
      continue;
    }
    if (decoder->items.data[trigger->item].last_crossing > last_event)
      last_event = decoder->items.data[trigger->item].last_crossing;
  }

  /* Owed hits and the ones seen */
  for (long g = 0; g < state->groups.size && !reason; g++) {
    const nd_group_t *group = &state->groups.data[g];
    int owed_to = 0;
    for (int s = 0; s < group->select_count; s++) {
      const nd_trigger_t *trigger = &state->triggers.data[state->selects.data[group->first_select + s]];
      if (trigger->accepted && trigger->item >= 0) owed_to++;
    }
    if (owed_to == 0) continue;
    if (owed_to > 1) {
      reason = "a stored hit is owed to more than one event";
    } else if (group->status == ND_GROUP_UNKNOWN || (group->status == ND_GROUP_LOST && !group->forced)) {
      reason = "a selected slot has an outcome the model cannot fix";
    }
    if (group->status != ND_GROUP_STORED) continue;
    for (int s = 0; s < group->select_count; s++) {
      const nd_trigger_t *trigger = &state->triggers.data[state->selects.data[group->first_select + s]];
      const nd_item_t *item;
      if (!trigger->accepted || trigger->item < 0) continue;
      item = &decoder->items.data[trigger->item];
      for (int e = 0; e < group->edge_count; e++) {
        const nd_edge_t *edge = &state->edges.data[group->first_edge + e];
        if (edge->uncertain) reason = "a selected hit has an uncertain leading edge";
        owed++;
        seen += event_has_pixel(item, edge->pixel / state->cols, edge->pixel % state->cols);
      }
    }
  }
  if (reason) {
    nd_error("drop balance cannot be checked: %s", reason);
    return;
  }

  late = last_counter_read(state, BALANCE_LATE_DISCARDS, last_event + BALANCE_SETTLE, &late_crossing);
  dropped = last_counter_read(state, BALANCE_HITS_DROPPED, last_event + BALANCE_SETTLE,
                              &dropped_crossing);
  if (late < 0 || dropped < 0) {
    nd_error("drop balance: no answered read of LATE_DISCARDS and HITS_DROPPED more than %d "
             "crossings after the last event left (crossing %ld)",
             BALANCE_SETTLE, last_event);
    return;
  }
  nd_check();
  if (late + dropped != owed - seen) {
    nd_error("drop balance: %ld owed hits, %ld seen in their events, so %ld missing, but "
             "LATE_DISCARDS %ld (crossing %ld) and HITS_DROPPED %ld (crossing %ld) add up to %ld",
             owed, seen, owed - seen, late, late_crossing, dropped, dropped_crossing,
             late + dropped);
  } else {
    nd_note("drop balance: %ld owed hits, %ld seen, %ld missing, LATE_DISCARDS %ld, "
            "HITS_DROPPED %ld",
            owed, seen, owed - seen, late, dropped);
  }
}
