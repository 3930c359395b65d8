#include <string.h>

#include "../../include/nzc_regs.h"
#include "svdpi.h"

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
    unsigned condition;
} nzc_tb_reg_t;

#define NZC_TB_REG_ROW(name, scope, offset, access, reset, mask, condition) \
    {#name, scope, offset, access, reset, mask, condition},

static const nzc_tb_reg_t registers[] = {NZC_REGS_TABLE(NZC_TB_REG_ROW)};

static const nzc_tb_reg_t *find(const char *name)
{
    for (size_t i = 0; i < sizeof(registers) / sizeof(registers[0]); i++)
        if (!strcmp(registers[i].name, name))
            return &registers[i];
    return 0;
}

/* byte address of a register, -1 when the header has no such name */
int nzc_tb_reg_addr(const char *name, int carrier)
{
    const nzc_tb_reg_t *reg = find(name);
    if (!reg)
        return -1;
    if (reg->scope == NZC_SCOPE_CARRIER)
        return (int)(NZC_CARRIER_BASE(carrier) + reg->offset);
    return (int)reg->offset;
}

int nzc_tb_reg_reset(const char *name)
{
    const nzc_tb_reg_t *reg = find(name);
    return reg ? (int)reg->reset : 0;
}

/* rows of the register table, for walks over every register */
int nzc_tb_reg_count(void)
{
    return (int)(sizeof(registers) / sizeof(registers[0]));
}

const char *nzc_tb_reg_name(int row)
{
    return row >= 0 && row < nzc_tb_reg_count() ? registers[row].name : "";
}

/* address for one carrier, access type, reset value and mask of a row; returns the scope */
int nzc_tb_reg_row(int row, int carrier, int *addr, int *access, int *reset, int *mask)
{
    const nzc_tb_reg_t *reg;
    if (row < 0 || row >= nzc_tb_reg_count())
        return -1;
    reg = &registers[row];
    *addr = (int)(reg->scope == NZC_SCOPE_CARRIER ? NZC_CARRIER_BASE(carrier) + reg->offset : reg->offset);
    *access = (int)reg->access;
    *reset = (int)reg->reset;
    *mask = (int)reg->mask;
    return (int)reg->scope;
}

/* 1 when the row is mapped only in builds with the equalizer */
int nzc_tb_reg_needs_eq(int row)
{
    if (row < 0 || row >= nzc_tb_reg_count())
        return 0;
    return registers[row].condition == NZC_COND_HAS_EQ;
}

int nzc_tb_ctx_addr(int carrier, int bank, int word, int half)
{
    return (int)(NZC_CARRIER_BASE(carrier) + NZC_C_CTX((unsigned)bank, (unsigned)word, (unsigned)half));
}

int nzc_tb_mod_addr(int carrier)
{
    return (int)(NZC_CARRIER_BASE(carrier) + NZC_MOD_WORD);
}

#ifdef __cplusplus
}
#endif
