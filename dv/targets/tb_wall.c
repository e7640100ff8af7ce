/* Wall-clock seconds since the first call, for progress lines */

#include <time.h>

#ifdef __cplusplus
extern "C" {
#endif

double tb_wall_seconds(void) {
  static struct timespec start;
  static int started;
  struct timespec now;
  clock_gettime(CLOCK_MONOTONIC, &now);
  if (!started) {
    start = now;
    started = 1;
  }
  return (double)(now.tv_sec - start.tv_sec) + 1e-9 * (double)(now.tv_nsec - start.tv_nsec);
}

#ifdef __cplusplus
}
#endif
