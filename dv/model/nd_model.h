/* Naiad-ROC reference model, stream decoder and scoreboard */

#ifndef ND_MODEL_H
#define ND_MODEL_H

#include <stdio.h>

#ifdef __cplusplus
extern "C" {
#endif

/*
 * Times are crossing numbers as the testbench counts them: crossing n is the
 * 12 cycles from a phase-0 cycle. Every call may come in any order within one
 * crossing, but crossings must not go backwards. A pixel is numbered
 * r * cols + c.
 */

/* Run setup, at time 0 before the reset is released */
void nd_model_init(int rows, int cols, unsigned chip_id);

/* rst_ni asserted in this crossing */
void nd_model_reset(long crossing);

/* rst_ni released in this crossing (optional; without it the chip is taken
   to be out of reset from the crossing of nd_model_reset on) */
void nd_model_reset_release(long crossing);

/* Lock level seen by the chip from this crossing on */
void nd_model_lock(long crossing, int lock);

/* Lock changed in one crossing, and the strobes after the effect crossing see it */
void nd_model_lock_exact(long crossing, long effect, int lock);

/* The strobe of this crossing comes this many cycles (1 to 11) after the
   grid of the strobes before it */
void nd_model_strobe_late(long crossing, int cycles);

/* Symbol whose strobe is at phase 0 of this crossing */
void nd_model_symbol(long crossing, unsigned symbol);

/* disc_i of one pixel holds this value from this crossing on */
void nd_model_disc(long crossing, int pixel, int value);

/* disc_i of one pixel holds this value from this port phase of this crossing on. Phase 0 is
   the cycle of the crossing's strobe, and the long crossing before a late strobe has phases up
   to 11 plus its delay. Changes of one pixel come in time order. */
void nd_model_disc_phase(long crossing, int phase, int pixel, int value);

/* inject_o of one pixel rose in this crossing */
void nd_model_inject_seen(long crossing, int pixel);

/* inject_o of one pixel holds this level from this port phase of this crossing on, which also
   times the pulse (use this or nd_model_inject_seen, not both) */
void nd_model_inject_level(long crossing, int phase, int pixel, int level);

/* Frame taken from a lane, payload as sent (still scrambled) */
void nd_model_frame(int lane, unsigned sync, unsigned long long payload, long crossing);

/* Comparison and summary, returns the number of errors */
int nd_model_finish(void);

/* Individual checks made by nd_model_finish */
long nd_model_checks(void);

/* Measured figures */
void nd_model_stats(FILE *out);

/* Same as nd_model_stats(stdout), for DPI callers */
void nd_model_report(void);

/* trim_o of one pixel as seen at the end of this crossing */
void nd_model_trim(long crossing, int pixel, unsigned value);

/* The token state of a core in this core column was cleared in this crossing, so the token
   it held is lost */
void nd_model_upset(long crossing, int column);

/* One copy of a triplicated register was flipped in this crossing, which counts one
   TMR_CORRECTIONS */
void nd_model_register_upset(long crossing);

/* Matrix reads of disabled columns taken since the last reset, each dropped at its command,
   all pixel and core counter reads, and COL_ENABLE writes */
long nd_model_disabled_reads(void);
long nd_model_matrix_reads(void);
long nd_model_enable_writes(void);

/* Scenario expectations: "no_timeouts" (1: a column-timeout token is an error),
   "counter_floor_K" (the last monitor frame of counter K shows at least this) and
   "status_held_floor" (every STATUS readback shows at least this many entries held) and
   "overtake_floor" (at least this many register and as many matrix readbacks leave ahead of
   an earlier matrix read of another core) and "exact_counters" (1: every read of
   HITS_LOST, COLUMN_TIMEOUTS and COLUMN_RESYNCS must be predicted exactly) and "drop_balance"
   (1: the last reads of LATE_DISCARDS and HITS_DROPPED must add up to the hits missing from
   their events) and
   "settled_drops" (1: HITS_DROPPED, LATE_DISCARDS and every core's dropped counter must be
   seen once no further drop can come) and "free_service_positions" (1: service frames may
   stand anywhere on a lane, for hand-built frame sequences only) */
void nd_model_option(const char *name, long value);

/* Symbol with its check field, code in bits 2:0 and data in bits 8:0 */
unsigned nd_model_make_symbol(unsigned code, unsigned data);

/*
 * Several chips in one run, numbered 0 to 3. Each call above is the one below for chip 0.
 * Initializing chip 0 starts a new run, so it clears the errors and every other chip, and
 * the other chips are initialized after it.
 */
void nd_model_chip_init(int chip, int rows, int cols, unsigned chip_id);
void nd_model_chip_reset(int chip, long crossing);
void nd_model_chip_reset_release(int chip, long crossing);
void nd_model_chip_lock(int chip, long crossing, int lock);
void nd_model_chip_lock_exact(int chip, long crossing, long effect, int lock);
void nd_model_chip_strobe_late(int chip, long crossing, int cycles);
void nd_model_chip_symbol(int chip, long crossing, unsigned symbol);
void nd_model_chip_disc(int chip, long crossing, int pixel, int value);
void nd_model_chip_disc_phase(int chip, long crossing, int phase, int pixel, int value);
void nd_model_chip_inject_seen(int chip, long crossing, int pixel);
void nd_model_chip_inject_level(int chip, long crossing, int phase, int pixel, int level);
void nd_model_chip_frame(int chip, int lane, unsigned sync, unsigned long long payload,
                         long crossing);
void nd_model_chip_trim(int chip, long crossing, int pixel, unsigned value);
void nd_model_chip_upset(int chip, long crossing, int column);
void nd_model_chip_register_upset(int chip, long crossing);
long nd_model_chip_disabled_reads(int chip);
long nd_model_chip_matrix_reads(int chip);
long nd_model_chip_enable_writes(int chip);
void nd_model_chip_option(int chip, const char *name, long value);
void nd_model_chip_stats(int chip, FILE *out);
void nd_model_chip_report(int chip);

/* Frame on merge_frame_i of one input in a cycle with its valid high, payload as on the port */
void nd_model_chip_input_frame(int chip, int input, unsigned sync, unsigned long long payload,
                               long crossing);

/* merge_lock_i of one input holds this level from this crossing on (inputs start unlocked) */
void nd_model_chip_input_lock(int chip, int input, long crossing, int lock);

/* A frame of a lane as it reaches the receiver, in arrival order, with the option lane_arrivals
   set; every lane's frames must arrive in the order of their takes */
void nd_model_chip_lane_arrival(int chip, int lane, unsigned sync, unsigned long long payload,
                                long crossing);

/* Every chip's comparison and summary, then the checks across chips; returns the number of
   errors. nd_model_finish is the same call. */
int nd_model_finish_all(void);

#ifdef __cplusplus
}
#endif

#endif
