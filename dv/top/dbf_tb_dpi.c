#include <stdint.h>
#include <stdlib.h>
#include <time.h>

#include "dbf_model.h"

uint32_t dbf_tb_mem_word(void *model, uint64_t addr) {
  uint8_t bytes[4];
  dbf_model_mem_read((const dbf_model *)model, addr, bytes, 4);
  return (uint32_t)bytes[0] | (uint32_t)bytes[1] << 8 | (uint32_t)bytes[2] << 16 | (uint32_t)bytes[3] << 24;
}

void dbf_tb_mem_write_word(void *model, uint64_t addr, uint32_t word) {
  uint8_t bytes[4] = {(uint8_t)word, (uint8_t)(word >> 8), (uint8_t)(word >> 16), (uint8_t)(word >> 24)};
  dbf_model_mem_write((dbf_model *)model, addr, bytes, 4);
}

/* statuses packed as first | second << 8 */
int dbf_tb_exec(void *model, const uint32_t *instr, int ring, int *statuses) {
  uint8_t status[2] = {0, 0};
  int count = dbf_model_exec((dbf_model *)model, instr, ring, status);
  *statuses = status[0] | status[1] << 8;
  return count;
}

/* the rows a SEND reads in one model, offered to the RECV of another */
void dbf_tb_xch_copy(void *from, void *to, int from_id, int tag, int first_row, int rows, int lanes) {
  size_t count = (size_t)rows * (size_t)lanes;
  uint32_t *words = malloc(count * sizeof *words);
  for (int r = 0; r < rows; r++)
    for (int b = 0; b < lanes; b++)
      words[(size_t)r * lanes + b] = dbf_model_spm_read((const dbf_model *)from, (uint32_t)(first_row + r), (uint32_t)b);
  dbf_model_xch_supply((dbf_model *)to, (uint32_t)from_id, (uint32_t)tag, words, count);
  free(words);
}

/* monotonic wall time, for the progress and speed lines */
double dbf_tb_wall_seconds(void) {
  struct timespec now;
  clock_gettime(CLOCK_MONOTONIC, &now);
  return (double)now.tv_sec + 1e-9 * (double)now.tv_nsec;
}
