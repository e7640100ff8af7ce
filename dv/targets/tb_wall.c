/* Wall-clock and processor seconds since the first call, for progress lines */

#include <time.h>

#ifdef __cplusplus
extern "C" {
#endif

static double seconds_since(clockid_t clock, struct timespec *start, int *started) {
  struct timespec now;
  clock_gettime(clock, &now);
  if (!*started) {
    *start = now;
    *started = 1;
  }
  return (double)(now.tv_sec - start->tv_sec) + 1e-9 * (double)(now.tv_nsec - start->tv_nsec);
}

double tb_wall_seconds(void) {
  static struct timespec start;
  static int started;
  return seconds_since(CLOCK_MONOTONIC, &start, &started);
}

/* Every thread of the process counts */
double tb_cpu_seconds(void) {
  static struct timespec start;
  static int started;
  return seconds_since(CLOCK_PROCESS_CPUTIME_ID, &start, &started);
}

#ifdef __cplusplus
}
#endif
