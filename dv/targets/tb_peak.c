/* Peak occupancies of a target run */

#define PEAK_KINDS 8

static int peaks[PEAK_KINDS];

#ifdef __cplusplus
extern "C" {
#endif

void tb_peak_note(int kind, int value) {
  if (kind >= 0 && kind < PEAK_KINDS && value > peaks[kind]) peaks[kind] = value;
}

int tb_peak_value(int kind) {
  return kind >= 0 && kind < PEAK_KINDS ? peaks[kind] : -1;
}

#ifdef __cplusplus
}
#endif
