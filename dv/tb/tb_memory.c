/* Memory of a run: resident set, C heap and the reference model's tables */

#include <malloc.h>
#include <stdint.h>
#include <stdio.h>

#include "../model/nd_model_priv.h"

#ifdef __cplusplus
extern "C" {
#endif

int64_t tb_model_symbols(void);
int64_t tb_model_changes(void);
int64_t tb_model_frames(void);

/* Every record the model keeps stands for an item the testbench handed to it,
   and a table at most doubles past its records. A symbol gives up to four
   triggers, each a trigger record of 96 bytes and a decoded event of 160. A
   discriminator change, injection or trim gives a pixel event of 24 bytes and
   its hit in up to four events, 20 bytes each. A frame gives a lane word of 16
   bytes and a frame time of 8. The fixed part covers the first allocation of
   every table. */
enum {
  BytesPerSymbol = 2 * 4 * (96 + 160),
  BytesPerChange = 2 * (24 + 4 * 20),
  BytesPerFrame = 2 * (16 + 8),
  FixedBytes = 1 << 20
};

double tb_resident_mb(void) {
  long pages = 0;
  long resident = -1;
  FILE *file = fopen("/proc/self/statm", "r");
  if (file == NULL) return -1.0;
  if (fscanf(file, "%ld %ld", &pages, &resident) != 2) resident = -1;
  fclose(file);
  return resident < 0 ? -1.0 : (double)resident * 4096.0 / 1e6;
}

double tb_heap_mb(void) {
  struct mallinfo2 info = mallinfo2();
  return (double)(info.uordblks + info.hblkhd) / 1e6;
}

double tb_model_mb(void) { return (double)nd_model_held_bytes() / 1e6; }

/* Returns 1 when the model holds more than its bound, and says so */
int tb_memory_check(int64_t crossing) {
  long long symbols = (long long)tb_model_symbols();
  long long changes = (long long)tb_model_changes();
  long long frames = (long long)tb_model_frames();
  long long held = nd_model_held_bytes();
  long long bound = BytesPerSymbol * symbols + BytesPerChange * changes + BytesPerFrame * frames +
                    (long long)FixedBytes;
  printf("memory: crossing %lld, model tables %.2f MB (bound %.2f MB for %lld symbols, %lld "
         "changes and %lld frames), resident %.0f MB\n",
         (long long)crossing, (double)held / 1e6, (double)bound / 1e6, symbols, changes, frames,
         tb_resident_mb());
  if (held > bound) {
    printf("memory: the model's tables hold %lld bytes, over their bound of %lld\n", held, bound);
    return 1;
  }
  return 0;
}

#ifdef __cplusplus
}
#endif
