#include <cstdio>
#include <cstring>

#include "svdpi.h"

#define MAX_RAMS 16
#define MAX_ROWS 4096
#define NUM_BANKS 2

struct ram_info {
  unsigned kind;
  int bank;
};

struct row_flips {
  unsigned count;
  unsigned pos[3];
  int sticky;
};

static struct ram_info rams[MAX_RAMS];
static unsigned num_rams;
static struct row_flips armed[NUM_BANKS][MAX_ROWS];
static struct row_flips written[NUM_BANKS][MAX_ROWS];

extern "C" {

unsigned dorl_ram_register(const char* path, unsigned kind, unsigned depth, unsigned width) {
  unsigned id = num_rams;
  (void)width;
  if (id >= MAX_RAMS) {
    fprintf(stderr, "tb_fault: too many RAMs\n");
    return MAX_RAMS;
  }
  num_rams++;
  rams[id].kind = kind;
  rams[id].bank = -1;
  if (kind == 2 && depth <= MAX_ROWS) {
    rams[id].bank = strstr(path, "gen_bank[1]") ? 1 : 0;
  }
  return id;
}

unsigned dorl_ram_write_hook(unsigned id, unsigned addr, unsigned* pos0, unsigned* pos1,
                             unsigned* pos2) {
  struct row_flips* arm;
  struct row_flips* seen;
  *pos0 = 0;
  *pos1 = 0;
  *pos2 = 0;
  if (id >= num_rams || rams[id].bank < 0 || addr >= MAX_ROWS) {
    return 0;
  }
  arm = &armed[rams[id].bank][addr];
  seen = &written[rams[id].bank][addr];
  *seen = *arm;
  if (!arm->sticky) {
    arm->count = 0;
  }
  *pos0 = seen->pos[0];
  *pos1 = seen->pos[1];
  *pos2 = seen->pos[2];
  return seen->count;
}

// flips applied to every later write of the row (sticky) or to the next one only
void tb_fault_arm(int bank, int row, int count, int pos0, int pos1, int pos2, int sticky) {
  struct row_flips* arm = &armed[bank][row];
  arm->count = (unsigned)count;
  arm->pos[0] = (unsigned)pos0;
  arm->pos[1] = (unsigned)pos1;
  arm->pos[2] = (unsigned)pos2;
  arm->sticky = sticky;
}

void tb_fault_clear() {
  memset(armed, 0, sizeof(armed));
}

// flipped bits of the row's last write that fall in [lo, hi)
int tb_fault_count(int bank, int row, int lo, int hi) {
  struct row_flips* seen = &written[bank][row];
  int hits = 0;
  for (unsigned i = 0; i < seen->count && i < 3; i++) {
    if ((int)seen->pos[i] >= lo && (int)seen->pos[i] < hi) {
      hits++;
    }
  }
  return hits;
}

// one bit per tag bank that registered with the hook
int tb_fault_banks() {
  int banks = 0;
  for (unsigned i = 0; i < num_rams; i++) {
    if (rams[i].bank >= 0) {
      banks |= 1 << rams[i].bank;
    }
  }
  return banks;
}

}
