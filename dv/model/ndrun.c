#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "nd_model.h"

static const char *kind_names = "PMBL";

static int load_image(const char *path)
{
  FILE *f = fopen(path, "r");
  unsigned int addr;
  unsigned long long data;
  int words = 0;

  if (!f) {
    perror(path);
    return -1;
  }
  while (fscanf(f, "%x %llx", &addr, &data) == 2) {
    nd_model_mem_write(addr, (long long)data, 0xff);
    words++;
  }
  if (!feof(f)) {
    fprintf(stderr, "%s: unparsed line after %d words\n", path, words);
    fclose(f);
    return -1;
  }
  fclose(f);
  return words;
}

static void print_record(int result)
{
  printf("%08x", nd_model_pc());
  if (result == ND_STEP_TRAP) {
    printf(" trap cause=%02x mcause=%d epc=%08x tval=%08x\n", nd_model_trap_cause(),
           nd_model_trap_mcause(), nd_model_trap_epc(), nd_model_trap_tval());
    return;
  }
  for (int i = 0; i < nd_model_reg_wr_count(); i++)
    printf(" r%d=%08x@%d", nd_model_reg_wr_addr(i), nd_model_reg_wr_data(i),
           nd_model_reg_wr_port(i));
  for (int i = 0; i < nd_model_acc_wr_count(); i++)
    printf(" a%d=%010llx@%d", nd_model_acc_wr_addr(i),
           (unsigned long long)nd_model_acc_wr_data(i), nd_model_acc_wr_port(i));
  for (int i = 0; i < nd_model_ptr_wr_count(); i++)
    printf(" %c%d=%08x@L%d", kind_names[nd_model_ptr_wr_kind(i)], nd_model_ptr_wr_idx(i),
           nd_model_ptr_wr_data(i), nd_model_ptr_wr_port(i));
  for (int i = 0; i < nd_model_store_count(); i++)
    printf(" [%08x]=%016llx/%02x@L%d", nd_model_store_addr(i),
           (unsigned long long)nd_model_store_data(i), nd_model_store_strb(i),
           nd_model_store_port(i));
  if (result == ND_STEP_HALT)
    printf(" halt");
  printf("\n");
}

int main(int argc, char **argv)
{
  const char *image = NULL;
  const char *dump = NULL;
  unsigned int dump_base = 0x20000, dump_bytes = 0x20000;
  long limit = 10000000;
  int trace = 0;
  int stuck_slot = -1, stuck_class = 0;

  for (int i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "-t"))
      trace = 1;
    else if (!strcmp(argv[i], "-n") && i + 1 < argc)
      limit = strtol(argv[++i], NULL, 0);
    else if (!strcmp(argv[i], "-s") && i + 2 < argc) {
      stuck_slot = atoi(argv[++i]);
      stuck_class = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "-o") && i + 1 < argc)
      dump = argv[++i];
    else if (!strcmp(argv[i], "-r") && i + 2 < argc) {
      dump_base = (unsigned int)strtoul(argv[++i], NULL, 0);
      dump_bytes = (unsigned int)strtoul(argv[++i], NULL, 0);
    } else if (argv[i][0] != '-' && !image)
      image = argv[i];
    else {
      fprintf(stderr, "usage: ndrun IMAGE [-t] [-n BUNDLES] [-s SLOT CLASS] [-o DUMP] [-r BASE BYTES]\n");
      return 2;
    }
  }
  if (!image) {
    fprintf(stderr, "usage: ndrun IMAGE [-t] [-n BUNDLES] [-s SLOT CLASS] [-o DUMP] [-r BASE BYTES]\n");
    return 2;
  }

  nd_model_reset();
  if (load_image(image) < 0)
    return 2;
  if (stuck_slot >= 0)
    nd_model_corrupt_operator(stuck_slot, stuck_class, 1);

  long steps = 0, traps = 0;
  int result = ND_STEP_COMMIT;
  while (steps < limit) {
    result = nd_model_step();
    steps++;
    if (result == ND_STEP_TRAP)
      traps++;
    if (trace)
      print_record(result);
    if (result == ND_STEP_HALT || result == ND_STEP_IDLE)
      break;
  }

  printf("steps %ld retired %u traps %ld cause %02x mcause %d %s\n", steps,
         nd_model_get_csr(0x032), traps, nd_model_get_csr(0x002), nd_model_get_csr(0x006),
         result == ND_STEP_HALT ? "halted" : "not halted");

  if (dump) {
    FILE *f = fopen(dump, "w");
    if (!f) {
      perror(dump);
      return 2;
    }
    for (unsigned int a = dump_base & ~7u; a < dump_base + dump_bytes; a += 8)
      fprintf(f, "%08x %016llx\n", a, (unsigned long long)nd_model_mem_read(a));
    fclose(f);
  }
  return result == ND_STEP_HALT ? 0 : 1;
}
