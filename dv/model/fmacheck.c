#include <stdio.h>

#include "nd_model_int.h"

int main(int argc, char **argv)
{
  unsigned int op, rm, s1, s2, s3, expected, expected_flags;
  int passed = 0, failed = 0;
  int fields;

  if (argc != 2) {
    fprintf(stderr, "usage: %s VECTORS\n", argv[0]);
    return 2;
  }
  FILE *f = fopen(argv[1], "r");
  if (!f) {
    perror(argv[1]);
    return 2;
  }

  while ((fields = fscanf(f, "%x %x %x %x %x %x %x", &op, &rm, &s1, &s2, &s3, &expected,
                          &expected_flags)) == 7) {
    int flags;
    uint32_t result = fma_execute((int)op, (int)rm, s1, s2, s3, &flags);
    if (result == expected && (unsigned int)flags == expected_flags) {
      passed++;
      continue;
    }
    if (failed < 20)
      printf("fmacheck: op %02x rm %u %08x %08x %08x gave %08x/%02x, expected %08x/%02x\n", op, rm,
             s1, s2, s3, result, flags, expected, expected_flags);
    failed++;
  }
  if (fields != EOF || passed + failed == 0) {
    printf("fmacheck: unparsed line after %d vectors\n", passed + failed);
    failed++;
  }
  fclose(f);

  printf("fmacheck: %d passed, %d failed\n", passed, failed);
  return failed != 0;
}
