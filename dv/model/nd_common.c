/* Error reports and small helpers shared by the model, decoder and scoreboard */

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>

#include "nd_model_priv.h"

static long error_total;
static long check_total;
static int error_chip = -1;

void *nd_realloc(void *pointer, size_t bytes) {
  void *result = realloc(pointer, bytes);
  if (result == NULL) {
    fprintf(stderr, "nd_model: out of memory\n");
    exit(2);
  }
  return result;
}

/* Only the first reports are printed, so a broken run stays readable */
void nd_error(const char *format, ...) {
  va_list args;
  error_total++;
  if (error_total > ND_MAX_REPORTS) {
    if (error_total == ND_MAX_REPORTS + 1) printf("nd_model: further errors not printed\n");
    return;
  }
  if (error_chip >= 0) {
    printf("nd_model ERROR: chip %d: ", error_chip);
  } else {
    printf("nd_model ERROR: ");
  }
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
}

void nd_note(const char *format, ...) {
  va_list args;
  if (error_chip >= 0) {
    printf("nd_model: chip %d: ", error_chip);
  } else {
    printf("nd_model: ");
  }
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
}

void nd_error_chip(int chip) { error_chip = chip; }

long nd_error_count(void) { return error_total; }

void nd_error_clear(void) {
  error_total = 0;
  check_total = 0;
}

void nd_check(void) { check_total++; }

long nd_check_count(void) { return check_total; }

unsigned nd_mode_lane_count(unsigned code) {
  switch (code & 3) {
    case 0:
      return 1;
    case 1:
      return 2;
    default:
      return 4;
  }
}

/* CRC-4, x^4 + x + 1, zero start, bit 11 first */
unsigned nd_symbol_crc(unsigned bits12) {
  unsigned crc = 0;
  for (int i = 11; i >= 0; i--) {
    unsigned feedback = ((crc >> 3) ^ (bits12 >> i)) & 1;
    crc = ((crc << 1) & 0xF) ^ (feedback ? 0x3 : 0x0);
  }
  return crc;
}

/* Codeword of each child pattern: 1 is 01, 2 is 10, 3 is 11 */
void nd_prefix_codes(unsigned table, unsigned code[4], unsigned length[4]) {
  /* Pattern sent by codeword 0, 10 and 11, per table */
  static const unsigned assignment[6][3] = {
      {1, 2, 3}, {1, 3, 2}, {2, 1, 3}, {2, 3, 1}, {3, 1, 2}, {3, 2, 1},
  };
  static const unsigned word[3] = {0x0, 0x2, 0x3};
  static const unsigned bits[3] = {1, 2, 2};
  unsigned row = table < 6 ? table : 0;
  code[0] = 0;
  length[0] = 0;
  for (int i = 0; i < 3; i++) {
    code[assignment[row][i]] = word[i];
    length[assignment[row][i]] = bits[i];
  }
}
