/* DPI glue between the chip testbench and the reference model */

#include <stdint.h>
#include <stdio.h>

#include "../model/nd_model.h"

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* Items handed to the model, which bound the size of its tables */
static long long handed_symbols;
static long long handed_changes;
static long long handed_frames;

int64_t tb_model_symbols(void) { return (int64_t)handed_symbols; }
int64_t tb_model_changes(void) { return (int64_t)handed_changes; }
int64_t tb_model_frames(void) { return (int64_t)handed_frames; }

void tb_model_init(int rows, int cols, int chip_id) { nd_model_init(rows, cols, (unsigned)chip_id); }

void tb_model_reset(int64_t crossing) { nd_model_reset((long)crossing); }

void tb_model_lock(int64_t crossing, int lock) { nd_model_lock((long)crossing, lock); }

void tb_model_strobe_late(int64_t crossing, int cycles) {
  nd_model_strobe_late((long)crossing, cycles);
}

void tb_model_symbol(int64_t crossing, int symbol) {
  handed_symbols++;
  nd_model_symbol((long)crossing, (unsigned)symbol & 0xFFFFu);
}

void tb_model_disc(int64_t crossing, int pixel, int value) {
  handed_changes++;
  nd_model_disc((long)crossing, pixel, value);
}

/* A model without the per-cycle entry links too, and a run that needs it fails */
extern void nd_model_disc_phase(long crossing, int phase, int pixel, int value)
    __attribute__((weak));

int tb_model_disc_phase(int64_t crossing, int phase, int pixel, int value) {
  handed_changes++;
  if (!nd_model_disc_phase) return -1;
  nd_model_disc_phase((long)crossing, phase, pixel, value);
  return 0;
}

void tb_model_inject_level(int64_t crossing, int phase, int pixel, int level) {
  handed_changes++;
  nd_model_inject_level((long)crossing, phase, pixel, level);
}

void tb_model_frame(int lane, int sync, uint64_t payload, int64_t crossing) {
  handed_frames++;
  nd_model_frame(lane, (unsigned)sync & 3u, (unsigned long long)payload, (long)crossing);
}

int tb_model_finish(void) { return nd_model_finish(); }

int64_t tb_model_checks(void) { return (int64_t)nd_model_checks(); }

void tb_model_stats(void) {
  nd_model_stats(stdout);
  fflush(stdout);
}

void tb_model_reset_release(int64_t crossing) { nd_model_reset_release((long)crossing); }

void tb_model_trim(int64_t crossing, int pixel, int value) {
  handed_changes++;
  nd_model_trim((long)crossing, pixel, (unsigned)value & 0xFu);
}

void tb_model_option(const char *name, int value) { nd_model_option(name, (long)value); }

void tb_model_upset(int64_t crossing, int column) { nd_model_upset((long)crossing, column); }

void tb_model_register_upset(int64_t crossing) { nd_model_register_upset((long)crossing); }

int tb_model_disabled_reads(void) { return (int)nd_model_disabled_reads(); }
int tb_model_matrix_reads(void) { return (int)nd_model_matrix_reads(); }
int tb_model_enable_writes(void) { return (int)nd_model_enable_writes(); }

void tb_model_lock_exact(int64_t crossing, int64_t effect, int lock) {
  nd_model_lock_exact((long)crossing, (long)effect, lock);
}

#ifdef __cplusplus
}
#endif
