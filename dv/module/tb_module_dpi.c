/* DPI glue between the module testbench and the reference model */

#include <stdint.h>
#include <stdio.h>

#include "../model/nd_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define CHIPS 4

/* The model keeps one chip, so only the primary is checked and the run fails */
int tb_module_model_init(int rows, int cols, int chip_ids) {
  nd_model_init(rows, cols, (unsigned)chip_ids & 7u);
  fprintf(stderr, "tb_module: this model checks the primary alone\n");
  return -1;
}

void tb_chip_model_reset(int chip, int64_t crossing) {
  if (chip == 0) nd_model_reset((long)crossing);
}

void tb_chip_model_reset_release(int chip, int64_t crossing) {
  if (chip == 0) nd_model_reset_release((long)crossing);
}

void tb_module_model_lock(int64_t crossing, int lock) { nd_model_lock((long)crossing, lock); }

void tb_module_model_symbol(int64_t crossing, int symbol) {
  nd_model_symbol((long)crossing, (unsigned)symbol & 0xFFFFu);
}

void tb_chip_model_disc(int chip, int64_t crossing, int pixel, int value) {
  if (chip == 0) nd_model_disc((long)crossing, pixel, value);
}

int tb_chip_model_disc_phase(int chip, int64_t crossing, int phase, int pixel, int value) {
  if (chip == 0) nd_model_disc_phase((long)crossing, phase, pixel, value);
  return 0;
}

void tb_chip_model_inject_seen(int chip, int64_t crossing, int pixel) {
  if (chip == 0) nd_model_inject_seen((long)crossing, pixel);
}

void tb_module_model_frame(int lane, int sync, uint64_t payload, int64_t crossing) {
  nd_model_frame(lane, (unsigned)sync & 3u, (unsigned long long)payload, (long)crossing);
}

void tb_chip_model_lane_frame(int chip, int lane, int sync, uint64_t payload, int64_t crossing) {
  (void)chip;
  (void)lane;
  (void)sync;
  (void)payload;
  (void)crossing;
}

void tb_module_model_input_frame(int input, int sync, uint64_t payload, int64_t crossing) {
  (void)input;
  (void)sync;
  (void)payload;
  (void)crossing;
}

void tb_module_model_input_lock(int input, int64_t crossing, int lock) {
  (void)input;
  (void)crossing;
  (void)lock;
}

void tb_chip_model_option(int chip, const char *name, int value) {
  if (chip == 0) nd_model_option(name, (long)value);
}

int tb_module_model_finish(void) { return nd_model_finish(); }

int64_t tb_module_model_checks(void) { return (int64_t)nd_model_checks(); }

void tb_module_model_stats(void) {
  nd_model_stats(stdout);
  fflush(stdout);
}

#ifdef __cplusplus
}
#endif
