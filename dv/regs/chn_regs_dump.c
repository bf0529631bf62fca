#include <stdio.h>

#include "chn_acl_regs.h"

#define CHN_REGS_SHOW(name) printf("%s 0x%llx\n", #name, (unsigned long long)(name));

int main(void)
{
#include "chn_regs_list.inc"
    return 0;
}
