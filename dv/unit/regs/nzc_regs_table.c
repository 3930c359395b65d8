#include "../../../include/nzc_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  const char *name;
  unsigned scope;
  unsigned offset;
  unsigned access;
  unsigned reset;
  unsigned mask;
  unsigned cond;
} nzc_reg_entry_t;

#define NZC_ENTRY(name, scope, offset, access, reset, mask, cond) \
  {#name, scope, offset, access, reset, mask, cond},

static const nzc_reg_entry_t table[] = {NZC_REGS_TABLE(NZC_ENTRY)};

int nzc_regs_count(void) { return (int)(sizeof table / sizeof table[0]); }

const char *nzc_regs_name(int index) { return table[index].name; }

void nzc_regs_entry(int index, int *scope, int *offset, int *access, int *reset, int *mask,
                    int *cond) {
  *scope = (int)table[index].scope;
  *offset = (int)table[index].offset;
  *access = (int)table[index].access;
  *reset = (int)table[index].reset;
  *mask = (int)table[index].mask;
  *cond = (int)table[index].cond;
}

unsigned nzc_regs_carrier_base(int carrier) { return NZC_CARRIER_BASE(carrier); }

unsigned nzc_regs_mod_word(void) { return NZC_MOD_WORD; }

unsigned nzc_regs_cmd(int which) {
  switch (which) {
    case 0: return NZC_CMD_START;
    case 1: return NZC_CMD_STOP;
    case 2: return NZC_CMD_RETUNE;
    case 3: return NZC_CMD_UPDATE;
    default: return NZC_CMD_DMA_RESTART;
  }
}

#ifdef __cplusplus
}
#endif
