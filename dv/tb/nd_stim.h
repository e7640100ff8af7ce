/* Stimulus generator of the chip testbench */

#ifndef ND_STIM_H
#define ND_STIM_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Scenario setup, returns 0 or -1 on a bad scenario */
int nd_stim_open(const char *path, int rows, int cols, int run_seed);

/* Named figures of the scenario for the testbench (see nd_stim.c) */
int nd_stim_value(const char *name);

/* Symbol for the strobe at phase 0 of a crossing (a multiple of 4) */
int nd_stim_symbol(int64_t crossing);

/* The same in parts, for a host that sends the commands of several generators on one
   line: the trigger symbol of this crossing or -1, the crossing of the next queued
   command or -1 when none is left, and that command's symbol */
int nd_stim_trigger(int64_t crossing);
int64_t nd_stim_next_command(void);
int nd_stim_take_command(void);

/* Lock level from this crossing on */
int nd_stim_lock(int64_t crossing);

/* 1 when rst_ni is to be pulsed just before this crossing starts */
int nd_stim_reset(int64_t crossing);

/* Reset or lock drop at a cycle offset in the symbol period starting at this
   crossing, or -1: reset fall (0), rise (1) and first symbol crossing taken
   after it (2); lock fall (4) and rise (5), crossing before the first symbol
   not taken (6) and before the first symbol taken again (7), and the cycles
   that crossing is longer than 12 (8) */
int nd_stim_phase(int64_t crossing, int what);

/* 1 when the serializers hold off in this crossing */
int nd_stim_hold(int64_t crossing);

/* Discriminator changes at phase 0 of a crossing: count, then pixel * 2 + level */
int nd_stim_changes(int64_t crossing);
int nd_stim_change(int index);

/* Changes at phases 1 and later of a crossing, in phase order: count, then
   phase << 20 | pixel * 2 + level */
int nd_stim_cycle_changes(int64_t crossing);
int nd_stim_cycle_change(int index);

/* inject_o of a pixel rose in this crossing, so answer with a hit */
void nd_stim_inject(int64_t crossing, int pixel);

/* Totals of what was generated */
void nd_stim_summary(void);

/* Check field of bits 15:4 of a symbol */
unsigned nd_stim_crc(unsigned bits);

#ifdef __cplusplus
}
#endif

#endif
