#include <stdint.h>

#include "common.h"

#define PAGE_SIZE 4096
#define POOL_PAGES 32

/* The pool is initialised data rather than bss, so the loaded image already holds the zeros. */
static uint64_t pool[POOL_PAGES][PAGE_SIZE / 8]
    __attribute__((aligned(PAGE_SIZE), section(".data.pagetables")));
static unsigned pool_used;

static uint64_t *pt_alloc(void)
{
  if (pool_used == POOL_PAGES)
    return 0;
  return pool[pool_used++];
}

static unsigned vpn(uint64_t va, int level)
{
  return (va >> (12 + 9 * level)) & 0x1ff;
}

/* PTE slot of va at the given level, creating the tables above it */
static uint64_t *pt_slot(uint64_t *root, int levels, uint64_t va, int level)
{
  uint64_t *table = root;

  for (int walk = levels - 1; walk > level; walk--) {
    uint64_t *entry = &table[vpn(va, walk)];
    if (!(*entry & PTE_V)) {
      uint64_t *next = pt_alloc();
      if (!next)
        return 0;
      *entry = (((uint64_t)next >> 12) << 10) | PTE_V;
    }
    table = (uint64_t *)((*entry >> 10) << 12);
  }
  return &table[vpn(va, level)];
}

static uint64_t pt_leaf(uint64_t pa, uint64_t flags)
{
  return ((pa >> 12) << 10) | flags;
}

static int pt_map(uint64_t *root, int levels, uint64_t va, uint64_t pa, int level, uint64_t flags)
{
  uint64_t *slot = pt_slot(root, levels, va, level);
  if (!slot)
    return -1;
  *slot = pt_leaf(pa, flags);
  return 0;
}

static uint64_t satp_value(int levels, unsigned asid, uint64_t *root)
{
  uint64_t mode = levels == 3 ? SATP_SV39 : SATP_SV48;
  return (mode << 60) | ((uint64_t)asid << 44) | ((uint64_t)root >> 12);
}

extern char page_straddle_first[], page_straddle_second[], page_jump_first[], page_jump_second[];
extern char page_user[], page_swap1[], page_swap2[], page_swap3[];
extern char page_no_execute[], page_not_accessed[], page_edge[], page_straddle_fault[];

/* Indexed by levels - 3 */
uint64_t vm_satp_a[2];
uint64_t vm_satp_b[2];
uint64_t vm_swap_pte[2];
uint64_t vm_swap_new;

#define KERNEL (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D | PTE_G)
#define CODE (PTE_V | PTE_R | PTE_X | PTE_A | PTE_D)

static uint64_t *vm_build(int levels, char *swap_page)
{
  uint64_t *root = pt_alloc();
  int error = 0;

  if (!root)
    return 0;

  // superpages of the kernel
  if (levels == 3)
    error |= pt_map(root, levels, ALIAS39 + RAM_BASE, RAM_BASE, 2, KERNEL);
  else
    error |= pt_map(root, levels, ALIAS48, 0, 3, KERNEL);
  error |= pt_map(root, levels, VA_GIGA, RAM_BASE, 2, KERNEL);
  error |= pt_map(root, levels, VA_MEGA, RAM_BASE, 1, KERNEL);

  // 4 KiB test pages
  error |= pt_map(root, levels, VA_STRADDLE_FIRST, (uint64_t)page_straddle_first, 0, CODE);
  error |= pt_map(root, levels, VA_STRADDLE_SECOND, (uint64_t)page_straddle_second, 0, CODE);
  error |= pt_map(root, levels, VA_JUMP_FIRST, (uint64_t)page_jump_first, 0, CODE);
  error |= pt_map(root, levels, VA_JUMP_SECOND, (uint64_t)page_jump_second, 0, CODE);
  error |= pt_map(root, levels, VA_USER, (uint64_t)page_user, 0, CODE | PTE_U);
  error |= pt_map(root, levels, VA_SWAP, (uint64_t)swap_page, 0, CODE);
  error |= pt_map(root, levels, VA_NO_EXECUTE, (uint64_t)page_no_execute, 0, PTE_V | PTE_R | PTE_A | PTE_D);
  error |= pt_map(root, levels, VA_NOT_ACCESSED, (uint64_t)page_not_accessed, 0, PTE_V | PTE_R | PTE_X);
  error |= pt_map(root, levels, VA_EDGE, (uint64_t)page_edge, 0, CODE);
  error |= pt_map(root, levels, VA_STRADDLE_FAULT, (uint64_t)page_straddle_fault, 0, CODE);
  error |= pt_map(root, levels, VA_BAD_PPN, 1ull << 48, 0, CODE);

  // last page below the canonical hole
  if (levels == 3)
    error |= pt_map(root, levels, VA_TOP39, (uint64_t)page_straddle_fault, 0, CODE);
  else
    error |= pt_map(root, levels, VA_TOP48, (uint64_t)page_edge, 0, CODE);

  return error ? 0 : root;
}

/* Build roots A (ASID 1) and B (ASID 2) for Sv39 or Sv48. B maps VA_SWAP elsewhere. */
int vm_setup(int levels)
{
  uint64_t *root_a = vm_build(levels, page_swap1);
  uint64_t *root_b = vm_build(levels, page_swap3);

  if (!root_a || !root_b)
    return 1;

  vm_satp_a[levels - 3] = satp_value(levels, 1, root_a);
  vm_satp_b[levels - 3] = satp_value(levels, 2, root_b);
  vm_swap_pte[levels - 3] = (uint64_t)pt_slot(root_a, levels, VA_SWAP, 0);
  vm_swap_new = pt_leaf((uint64_t)page_swap2, CODE);
  return 0;
}
