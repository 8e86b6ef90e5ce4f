// Reads an image and access list and prints the reference model's result for each access
#include <inttypes.h>
#include <stdio.h>
#include <string.h>

#include "ist_model.h"

#define SETUP_TIME 0
#define WALK_TIME 1000
#define CORE 0

int main(int argc, char **argv) {
  FILE *input;
  char keyword[16];
  int errors = 0;

  if (argc != 2) {
    fprintf(stderr, "usage: %s model_input.txt\n", argv[0]);
    return 2;
  }
  input = fopen(argv[1], "r");
  if (!input) {
    perror(argv[1]);
    return 2;
  }

  ist_model_clear();
  while (fscanf(input, "%15s", keyword) == 1) {
    if (!strcmp(keyword, "mem")) {
      uint64_t addr;
      uint64_t data;
      if (fscanf(input, "%" SCNu64 " %" SCNu64, &addr, &data) != 2) {
        errors++;
        break;
      }
      ist_mem_write(addr, data, SETUP_TIME);
    } else if (!strcmp(keyword, "pmp")) {
      int core;
      int index;
      int cfg;
      uint64_t addr;
      if (fscanf(input, "%d %d %d %" SCNu64, &core, &index, &cfg, &addr) != 4) {
        errors++;
        break;
      }
      ist_model_pmp_write(core, index, cfg, addr, SETUP_TIME);
    } else if (!strcmp(keyword, "acc")) {
      int number;
      uint64_t va;
      int access;
      int priv;
      uint64_t satp;
      int status;
      ist_result_t result;
      if (fscanf(input, "%d %" SCNu64 " %d %d %" SCNu64 " %d", &number, &va, &access, &priv, &satp, &status) != 6) {
        errors++;
        break;
      }
      memset(&result, 0, sizeof(result));
      ist_model_translate(CORE, va, access, priv, satp, status, WALK_TIME, &result);
      printf("%d %d %d 0x%" PRIx64 " %d %d\n", number, result.fault, result.cause, result.pa, result.size,
             result.pbmt);
    } else {
      errors++;
      break;
    }
  }
  fclose(input);
  if (errors) {
    fprintf(stderr, "%s: malformed input\n", argv[1]);
    return 2;
  }
  return 0;
}
