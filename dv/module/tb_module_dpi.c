/* DPI glue between the module testbench and the reference model, one instance a chip */

#include <stdint.h>
#include <stdio.h>

#include "../model/nd_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define CHIPS 4
#define PRIMARY 0

/* Chip IDs come packed a byte a chip. The primary's instance goes first, since
   its init starts the run afresh. */
int tb_module_model_init(int rows, int cols, int chip_ids) {
  for (int chip = 0; chip < CHIPS; chip++)
    nd_model_chip_init(chip, rows, cols, ((unsigned)chip_ids >> (8 * chip)) & 7u);
  return 0;
}

void tb_chip_model_reset(int chip, int64_t crossing) { nd_model_chip_reset(chip, (long)crossing); }

void tb_chip_model_reset_release(int chip, int64_t crossing) {
  nd_model_chip_reset_release(chip, (long)crossing);
}

void tb_module_model_lock(int64_t crossing, int lock) {
  for (int chip = 0; chip < CHIPS; chip++) nd_model_chip_lock(chip, (long)crossing, lock);
}

void tb_module_model_symbol(int64_t crossing, int symbol) {
  for (int chip = 0; chip < CHIPS; chip++)
    nd_model_chip_symbol(chip, (long)crossing, (unsigned)symbol & 0xFFFFu);
}

void tb_chip_model_disc(int chip, int64_t crossing, int pixel, int value) {
  nd_model_chip_disc(chip, (long)crossing, pixel, value);
}

int tb_chip_model_disc_phase(int chip, int64_t crossing, int phase, int pixel, int value) {
  nd_model_chip_disc_phase(chip, (long)crossing, phase, pixel, value);
  return 0;
}

void tb_chip_model_inject_seen(int chip, int64_t crossing, int pixel) {
  nd_model_chip_inject_seen(chip, (long)crossing, pixel);
}

void tb_module_model_frame(int lane, int sync, uint64_t payload, int64_t crossing) {
  nd_model_chip_frame(PRIMARY, lane, (unsigned)sync & 3u, (unsigned long long)payload,
                      (long)crossing);
}

/* A model without the arrival entry links too, and a run with lane delays fails */
extern void nd_model_chip_lane_arrival(int chip, int lane, unsigned sync, unsigned long long payload,
                                       long crossing) __attribute__((weak));

int tb_module_model_arrival(int lane, int sync, uint64_t payload, int64_t crossing) {
  if (!nd_model_chip_lane_arrival) return -1;
  nd_model_chip_lane_arrival(PRIMARY, lane, (unsigned)sync & 3u, (unsigned long long)payload,
                             (long)crossing);
  return 0;
}

void tb_chip_model_lane_frame(int chip, int lane, int sync, uint64_t payload, int64_t crossing) {
  nd_model_chip_frame(chip, lane, (unsigned)sync & 3u, (unsigned long long)payload,
                      (long)crossing);
}

void tb_module_model_input_frame(int input, int sync, uint64_t payload, int64_t crossing) {
  nd_model_chip_input_frame(PRIMARY, input, (unsigned)sync & 3u, (unsigned long long)payload,
                            (long)crossing);
}

void tb_module_model_input_lock(int input, int64_t crossing, int lock) {
  nd_model_chip_input_lock(PRIMARY, input, (long)crossing, lock);
}

void tb_chip_model_option(int chip, const char *name, int value) {
  nd_model_chip_option(chip, name, (long)value);
}

int tb_module_model_finish(void) { return nd_model_finish_all(); }

int64_t tb_module_model_checks(void) { return (int64_t)nd_model_checks(); }

void tb_module_model_stats(void) {
  for (int chip = 0; chip < CHIPS; chip++) {
    printf("tb_module: figures of chip %d\n", chip);
    nd_model_chip_stats(chip, stdout);
  }
  fflush(stdout);
}

#ifdef __cplusplus
}
#endif
