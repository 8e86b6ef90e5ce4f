// Unit tests of the reference model, with expected values worked by hand from the
// privileged specification
#include <stdio.h>
#include <string.h>

#include "ist_model.h"

static int failures;
static int checks;

#define SV39 (8ull << 60)
#define SV48 (9ull << 60)
#define LEAF_RWX (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define LOAD_OK_STATUS ST_M_PBMTE

static uint64_t pte_of(uint64_t ppn, uint64_t flags) { return (ppn << PTE_PPN_SHIFT) | flags; }

static void expect_pa(const char *name, int core, uint64_t va, int access, int priv, uint64_t satp, int status,
                      uint64_t pa, int size, int pbmt) {
  ist_result_t r;
  ist_model_translate(core, va, access, priv, satp, status, 1000000, &r);
  checks++;
  if (r.fault || r.pa != pa || r.size != size || r.pbmt != pbmt) {
    failures++;
    printf("FAIL %s: fault %d cause %d pa %llx size %d pbmt %d, expected pa %llx size %d pbmt %d\n", name, r.fault,
           r.cause, (unsigned long long)r.pa, r.size, r.pbmt, (unsigned long long)pa, size, pbmt);
  }
}

static void expect_fault(const char *name, int core, uint64_t va, int access, int priv, uint64_t satp, int status,
                         int cause) {
  ist_result_t r;
  ist_model_translate(core, va, access, priv, satp, status, 1000000, &r);
  checks++;
  if (!r.fault || r.cause != cause) {
    failures++;
    printf("FAIL %s: fault %d cause %d pa %llx, expected cause %d\n", name, r.fault, r.cause,
           (unsigned long long)r.pa, cause);
  }
}

static void expect_check(const char *name, int want_ok, int core, uint64_t va, uint64_t satp, uint64_t accept,
                         uint64_t resp, int fault, int cause, uint64_t pa, int size) {
  int bad = ist_model_check(core, va, ACC_LOAD, PRIV_S, satp, LOAD_OK_STATUS, accept, resp, fault, cause, pa, size, 0);
  checks++;
  if (bad == want_ok) {
    failures++;
    printf("FAIL %s: check %s, %s\n", name, bad ? "rejected" : "accepted", ist_model_message());
  }
}

// PMP entry 0 as NAPOT over everything, readable
static void pmp_open(int core, uint64_t time) { ist_model_pmp_write(core, 0, 0x18 | 1, (1ull << 54) - 1, time); }

static void test_sizes(void) {
  uint64_t root;
  uint64_t satp;
  uint64_t root48;
  uint64_t satp48;

  ist_model_clear();
  pmp_open(0, 0);
  root = ist_pt_alloc(0);
  satp = SV39 | (5ull << 44) | (root >> 12);

  ist_pt_map(root, 3, 0x1234567abcull, 0, pte_of(0xabcde, LEAF_RWX), 0);
  expect_pa("sv39 4k", 0, 0x1234567abcull, ACC_LOAD, PRIV_S, satp, 0, 0xabcdeabcull, SZ_4K, 0);
  expect_pa("sv39 4k store", 0, 0x1234567abcull, ACC_STORE, PRIV_S, satp, 0, 0xabcdeabcull, SZ_4K, 0);
  expect_pa("sv39 4k fetch", 0, 0x1234567abcull, ACC_FETCH, PRIV_S, satp, 0, 0xabcdeabcull, SZ_4K, 0);

  ist_pt_map(root, 3, 0x40601234ull, 1, pte_of(0x40000, LEAF_RWX), 0);
  expect_pa("sv39 2m", 0, 0x40601234ull, ACC_LOAD, PRIV_S, satp, 0, 0x40001234ull, SZ_2M, 0);
  expect_pa("sv39 2m other 4k", 0, 0x407ff008ull, ACC_LOAD, PRIV_S, satp, 0, 0x401ff008ull, SZ_2M, 0);

  ist_pt_map(root, 3, 0x8456789abull, 2, pte_of(0x80000, LEAF_RWX), 0);
  expect_pa("sv39 1g", 0, 0x8456789abull, ACC_LOAD, PRIV_S, satp, 0, 0x856789abull, SZ_1G, 0);

  // NAPOT: PPN[3:0] = 1000 selects 64 KiB, and the VA supplies bits 15:12
  ist_pt_map(root, 3, 0x100035abcull, 0, pte_of(0x12348, LEAF_RWX | PTE_N), 0);
  expect_pa("sv39 64k", 0, 0x100035abcull, ACC_LOAD, PRIV_S, satp, 0, 0x12345abcull, SZ_64K, 0);

  // PBMT passes through with PBMTE set
  ist_pt_map(root, 3, 0x200001000ull, 0, pte_of(0x777, LEAF_RWX | (2ull << PTE_PBMT_SHIFT)), 0);
  expect_pa("pbmt io", 0, 0x200001010ull, ACC_LOAD, PRIV_S, satp, ST_M_PBMTE, 0x777010ull, SZ_4K, 2);
  expect_fault("pbmt without pbmte", 0, 0x200001010ull, ACC_LOAD, PRIV_S, satp, 0, 13);

  // Sv48, 512 GiB at index 0xff, and a 4 KiB page four levels down
  root48 = ist_pt_alloc(0);
  satp48 = SV48 | (6ull << 44) | (root48 >> 12);
  ist_pt_map(root48, 4, 0x7f8012345678ull, 3, pte_of(0x8000000, LEAF_RWX), 0);
  expect_pa("sv48 512g", 0, 0x7f8012345678ull, ACC_LOAD, PRIV_S, satp48, 0, 0x8012345678ull, SZ_512G, 0);
  ist_pt_map(root48, 4, 0xffff800000003008ull, 0, pte_of(0x5555, LEAF_RWX), 0);
  expect_pa("sv48 4k high", 0, 0xffff800000003008ull, ACC_LOAD, PRIV_S, satp48, 0, 0x5555008ull, SZ_4K, 0);
  ist_pt_map(root48, 4, 0x12345600000ull, 1, pte_of(0x1400, LEAF_RWX), 0);
  expect_pa("sv48 2m", 0, 0x123456abcdeull, ACC_LOAD, PRIV_S, satp48, 0, 0x14abcdeull, SZ_2M, 0);
  ist_pt_map(root48, 4, 0x400c0000000ull, 2, pte_of(0x4c0000, LEAF_RWX), 0);
  expect_pa("sv48 1g", 0, 0x400c1234568ull, ACC_LOAD, PRIV_S, satp48, 0, 0x4c1234568ull, SZ_1G, 0);

  // Untranslated requests
  expect_pa("m mode", 0, 0x00ff123456789abcull, ACC_LOAD, PRIV_M, satp, 0, 0xff123456789abcull, SZ_4K, 0);
  expect_pa("bare", 0, 0x1000ull, ACC_STORE, PRIV_S, 0, 0, 0x1000ull, SZ_4K, 0);
  expect_fault("bare high bits", 0, 0x0100000000001000ull, ACC_STORE, PRIV_S, 0, 0, 7);
  expect_fault("m high bits", 0, 0x8000000000000000ull, ACC_FETCH, PRIV_M, satp, 0, 1);
}

static void test_faults(void) {
  uint64_t root;
  uint64_t satp;
  uint64_t slot;
  uint64_t va;

  ist_model_clear();
  pmp_open(0, 0);
  root = ist_pt_alloc(0);
  satp = SV39 | (root >> 12);

  // Canonical form
  expect_fault("sv39 noncanonical", 0, 0x0000004000000000ull, ACC_LOAD, PRIV_S, satp, 0, 13);
  expect_fault("sv39 noncanonical fetch", 0, 0xffffff0000000000ull - 0x8000000000ull, ACC_FETCH, PRIV_S, satp, 0,
               12);
  expect_fault("sv48 noncanonical", 0, 0x0000800000000000ull, ACC_STORE, PRIV_S, SV48 | (root >> 12), 0, 15);

  // Invalid, W without R, reserved bits, PBMT 3
  expect_fault("unmapped", 0, 0x5000ull, ACC_LOAD, PRIV_S, satp, 0, 13);
  ist_pt_map(root, 3, 0x6000ull, 0, pte_of(0x10, PTE_V | PTE_W | PTE_A | PTE_D), 0);
  expect_fault("w without r", 0, 0x6000ull, ACC_LOAD, PRIV_S, satp, 0, 13);
  ist_pt_map(root, 3, 0x7000ull, 0, pte_of(0x10, LEAF_RWX) | (1ull << 57), 0);
  expect_fault("reserved bit", 0, 0x7000ull, ACC_STORE, PRIV_S, satp, 0, 15);
  ist_pt_map(root, 3, 0x8000ull, 0, pte_of(0x10, LEAF_RWX) | (3ull << PTE_PBMT_SHIFT), 0);
  expect_fault("pbmt 3", 0, 0x8000ull, ACC_FETCH, PRIV_S, satp, ST_M_PBMTE, 12);

  // NAPOT misuse
  ist_pt_map(root, 3, 0x10000ull, 0, pte_of(0x14, LEAF_RWX | PTE_N), 0);
  expect_fault("napot bad ppn", 0, 0x10000ull, ACC_LOAD, PRIV_S, satp, 0, 13);
  ist_pt_map(root, 3, 0x1000000000ull, 1, pte_of(0x8, LEAF_RWX | PTE_N), 0);
  expect_fault("napot level 1", 0, 0x1000000000ull, ACC_LOAD, PRIV_S, satp, 0, 13);

  // Non-leaf reserved bits and a pointer at level 0
  va = 0x2000000000ull;
  slot = ist_pt_slot(root, 3, va, 1, 0);
  ist_mem_write(slot, pte_of(ist_pt_alloc(0) >> 12, PTE_V | PTE_A), 0);
  expect_fault("nonleaf A", 0, va, ACC_LOAD, PRIV_S, satp, 0, 13);
  ist_mem_write(slot, pte_of(ist_pt_alloc(0) >> 12, PTE_V | PTE_U), 0);
  expect_fault("nonleaf U", 0, va, ACC_LOAD, PRIV_S, satp, 0, 13);
  ist_mem_write(slot, pte_of(ist_pt_alloc(0) >> 12, PTE_V | PTE_N), 0);
  expect_fault("nonleaf N", 0, va, ACC_LOAD, PRIV_S, satp, 0, 13);
  ist_mem_write(slot, pte_of(ist_pt_alloc(0) >> 12, PTE_V | (1ull << PTE_PBMT_SHIFT)), 0);
  expect_fault("nonleaf pbmt", 0, va, ACC_LOAD, PRIV_S, satp, ST_M_PBMTE, 13);
  ist_pt_map(root, 3, 0x3000000000ull, 0, pte_of(ist_pt_alloc(0) >> 12, PTE_V), 0);
  expect_fault("pointer at level 0", 0, 0x3000000000ull, ACC_LOAD, PRIV_S, satp, 0, 13);

  // Misaligned superpages
  ist_pt_map(root, 3, 0x4000200000ull, 1, pte_of(0x401, LEAF_RWX), 0);
  expect_fault("misaligned 2m", 0, 0x4000200000ull, ACC_LOAD, PRIV_S, satp, 0, 13);
  ist_pt_map(root, 3, 0x5000000000ull, 2, pte_of(0x40200, LEAF_RWX), 0);
  expect_fault("misaligned 1g", 0, 0x5000000000ull, ACC_STORE, PRIV_S, satp, 0, 15);

  // Svade
  ist_pt_map(root, 3, 0x9000ull, 0, pte_of(0x20, PTE_V | PTE_R | PTE_W | PTE_D), 0);
  expect_fault("A clear", 0, 0x9000ull, ACC_LOAD, PRIV_S, satp, 0, 13);
  ist_pt_map(root, 3, 0xa000ull, 0, pte_of(0x21, PTE_V | PTE_R | PTE_W | PTE_A), 0);
  expect_pa("D clear load", 0, 0xa000ull, ACC_LOAD, PRIV_S, satp, 0, 0x21000ull, SZ_4K, 0);
  expect_fault("D clear store", 0, 0xa000ull, ACC_STORE, PRIV_S, satp, 0, 15);
  expect_fault("D clear amo", 0, 0xa000ull, ACC_AMO, PRIV_S, satp, 0, 15);

  // Permissions, U, SUM and MXR
  ist_pt_map(root, 3, 0xb000ull, 0, pte_of(0x22, PTE_V | PTE_X | PTE_A), 0);
  expect_fault("load from X only", 0, 0xb000ull, ACC_LOAD, PRIV_S, satp, 0, 13);
  expect_pa("load from X with MXR", 0, 0xb000ull, ACC_LOAD, PRIV_S, satp, ST_MXR, 0x22000ull, SZ_4K, 0);
  expect_pa("hlvx from X", 0, 0xb000ull, ACC_HLVX, PRIV_S, satp, 0, 0x22000ull, SZ_4K, 0);
  expect_fault("store to X only", 0, 0xb000ull, ACC_STORE, PRIV_S, satp, ST_MXR, 15);
  ist_pt_map(root, 3, 0xc000ull, 0, pte_of(0x23, PTE_V | PTE_R | PTE_A | PTE_D), 0);
  expect_fault("fetch from R only", 0, 0xc000ull, ACC_FETCH, PRIV_S, satp, 0, 12);
  expect_fault("hlvx from R only", 0, 0xc000ull, ACC_HLVX, PRIV_S, satp, 0, 13);
  expect_fault("U to S page", 0, 0xc000ull, ACC_LOAD, PRIV_U, satp, 0, 13);
  ist_pt_map(root, 3, 0xd000ull, 0, pte_of(0x24, LEAF_RWX | PTE_U), 0);
  expect_pa("U to U page", 0, 0xd000ull, ACC_STORE, PRIV_U, satp, 0, 0x24000ull, SZ_4K, 0);
  expect_fault("S load U page", 0, 0xd000ull, ACC_LOAD, PRIV_S, satp, 0, 13);
  expect_pa("S load U page SUM", 0, 0xd000ull, ACC_LOAD, PRIV_S, satp, ST_SUM, 0x24000ull, SZ_4K, 0);
  expect_fault("S fetch U page SUM", 0, 0xd000ull, ACC_FETCH, PRIV_S, satp, ST_SUM, 12);

  // PMA and PMP of the PTE reads, and bus errors
  expect_fault("table in I/O", 0, 0x1000ull, ACC_LOAD, PRIV_S, SV39 | (0xc000000000ull >> 12), 0, 5);
  expect_fault("table in I/O store", 0, 0x1000ull, ACC_STORE, PRIV_S, SV39 | (0xc000000000ull >> 12), 0, 7);
  expect_fault("no pmp entry", 1, 0xd000ull, ACC_FETCH, PRIV_U, satp, 0, 1);
  ist_model_pmp_write(1, 0, 0x08 | 1, (root + 4096) >> 2, 0);
  expect_fault("pmp tor below root only", 1, 0xd000ull, ACC_LOAD, PRIV_U, satp, 0, 5);
  ist_model_pmp_write(1, 0, 0x18 | 1, (1ull << 54) - 1, 0);
  ist_model_pmp_write(1, 0, 0x18 | 2, (1ull << 54) - 1, 0);
  expect_fault("pmp without R", 1, 0xd000ull, ACC_LOAD, PRIV_U, satp, 0, 5);
  ist_model_pmp_write(1, 1, 0x18 | 1, (1ull << 54) - 1, 0);
  expect_fault("pmp lowest entry decides", 1, 0xd000ull, ACC_LOAD, PRIV_U, satp, 0, 5);
  ist_model_pmp_write(1, 0, 0x10 | 1, root >> 2, 0);
  expect_fault("pmp na4 partial", 1, 0xd000ull, ACC_LOAD, PRIV_U, satp, 0, 5);
  ist_model_pmp_write(1, 0, 0, 0, 0);
  expect_pa("pmp second entry", 1, 0xd000ull, ACC_LOAD, PRIV_U, satp, 0, 0x24000ull, SZ_4K, 0);

  slot = ist_pt_slot(root, 3, 0xe000ull, 0, 0);
  ist_mem_write(slot, pte_of(0x25, LEAF_RWX), 0);
  ist_mem_set_err(slot, RESP_SLVERR, 0);
  expect_fault("slverr", 0, 0xe000ull, ACC_STORE, PRIV_S, satp, 0, 7);
  ist_mem_set_err(slot, RESP_DECERR, 0);
  expect_fault("decerr", 0, 0xe000ull, ACC_FETCH, PRIV_S, satp, 0, 1);
  ist_mem_set_err(slot, RESP_OKAY, 0);
  expect_pa("error cleared", 0, 0xe000ull, ACC_FETCH, PRIV_S, satp, 0, 0x25000ull, SZ_4K, 0);
}

static void test_ordering(void) {
  uint64_t root;
  uint64_t satp;
  uint64_t slot;
  uint64_t slot2m;
  uint64_t va = 0x123000ull;

  ist_model_clear();
  pmp_open(0, 0);
  pmp_open(1, 0);
  pmp_open(2, 0);
  root = ist_pt_alloc(0);
  satp = SV39 | (7ull << 44) | (root >> 12);
  slot = ist_pt_map(root, 3, va, 0, pte_of(0x100, LEAF_RWX), 0);
  ist_mem_write(slot, pte_of(0x200, LEAF_RWX), 100);

  // No fence yet, so either version is allowed, but never one after the response
  expect_check("old before fence", 1, 0, va, satp, 150, 160, 0, 0, 0x100000ull, SZ_4K);
  expect_check("new before fence", 1, 0, va, satp, 150, 160, 0, 0, 0x200000ull, SZ_4K);
  expect_check("new not yet written", 0, 0, va, satp, 50, 60, 0, 0, 0x200000ull, SZ_4K);
  expect_check("wrong pa", 0, 0, va, satp, 150, 160, 0, 0, 0x300000ull, SZ_4K);
  expect_check("wrong size", 0, 0, va, satp, 150, 160, 0, 0, 0x100000ull, SZ_2M);
  expect_check("fault not allowed", 0, 0, va, satp, 150, 160, 1, 13, 0, 0);

  // Fences that do not cover the page
  ist_model_fence_done(0, FI_SFENCE_VMA, 1, 0x124000ull, 0, 0, 200);
  ist_model_fence_done(0, FI_SFENCE_VMA, 0, 0, 1, 8, 210);
  ist_model_fence_done(1, FI_SFENCE_VMA, 0, 0, 0, 0, 220);
  ist_model_fence_done(0, FI_HFENCE_VVMA, 0, 0, 0, 0, 225);
  expect_check("old after other fences", 1, 0, va, satp, 250, 260, 0, 0, 0x100000ull, SZ_4K);

  // A covering address fence
  ist_model_fence_done(0, FI_SFENCE_VMA, 1, va + 0x10, 1, 7, 300);
  expect_check("old after covering fence", 0, 0, va, satp, 350, 360, 0, 0, 0x100000ull, SZ_4K);
  expect_check("new after covering fence", 1, 0, va, satp, 350, 360, 0, 0, 0x200000ull, SZ_4K);
  expect_check("old accepted with the done", 1, 0, va, satp, 300, 360, 0, 0, 0x100000ull, SZ_4K);
  expect_check("other core not covered", 1, 2, va, satp, 350, 360, 0, 0, 0x100000ull, SZ_4K);

  // A local fence never restarts a request that it finds in flight, so the old
  // translation stays allowed however late the answer, and only for that request
  expect_check("pre-fence request answered late", 1, 0, va, satp, 290, 5000, 0, 0, 0x100000ull, SZ_4K);
  expect_check("post-fence request after a late answer", 0, 0, va, satp, 301, 5001, 0, 0, 0x100000ull, SZ_4K);

  // A global leaf escapes an ASID fence
  ist_mem_write(slot, pte_of(0x300, LEAF_RWX | PTE_G), 400);
  ist_mem_write(slot, pte_of(0x400, LEAF_RWX | PTE_G), 410);
  ist_model_fence_done(0, FI_SFENCE_VMA, 0, 0, 1, 7, 420);
  expect_check("global survives asid fence", 1, 0, va, satp, 450, 460, 0, 0, 0x300000ull, SZ_4K);
  expect_check("nonglobal dropped by asid fence", 0, 0, va, satp, 450, 460, 0, 0, 0x200000ull, SZ_4K);

  // Svinval: covered only once SFENCE.INVAL.IR is done
  ist_model_fence_done(0, FI_SINVAL_VMA, 1, va, 0, 0, 500);
  expect_check("sinval queued", 1, 0, va, satp, 550, 560, 0, 0, 0x300000ull, SZ_4K);
  ist_model_fence_done(0, FI_SFENCE_W_INVAL, 0, 0, 0, 0, 505);
  ist_model_fence_done(0, FI_SFENCE_INVAL_IR, 0, 0, 0, 0, 600);
  expect_check("sinval done", 0, 0, va, satp, 650, 660, 0, 0, 0x300000ull, SZ_4K);
  expect_check("sinval done new", 1, 0, va, satp, 650, 660, 0, 0, 0x400000ull, SZ_4K);

  // Superpage covered by a fence anywhere in it, and a broadcast covers every core
  slot2m = ist_pt_map(root, 3, 0x40000000ull, 1, pte_of(0x1000, LEAF_RWX), 700);
  ist_mem_write(slot2m, pte_of(0x1200, LEAF_RWX), 710);
  ist_model_fence_done(0, FI_SFENCE_VMA, 1, 0x401ff000ull, 0, 0, 720);
  expect_check("2m fence elsewhere in page", 0, 0, 0x40000010ull, satp, 750, 760, 0, 0, 0x1000010ull,
               SZ_2M);
  expect_check("2m new", 1, 0, 0x40000010ull, satp, 750, 760, 0, 0, 0x1200010ull, SZ_2M);
  expect_check("2m other core old", 1, 1, 0x40000010ull, satp, 750, 760, 0, 0, 0x1000010ull, SZ_2M);
  ist_model_broadcast_done(1, 0x40000000ull, 0, 0, 800);
  expect_check("2m broadcast", 0, 1, 0x40000010ull, satp, 850, 860, 0, 0, 0x1000010ull, SZ_2M);

  // A non-leaf change needs a fence without address
  ist_mem_write(ist_pt_slot(root, 3, 0x40000000ull, 2, 0), 0, 900);
  ist_model_fence_done(0, FI_SFENCE_VMA, 1, 0x40000000ull, 0, 0, 910);
  expect_check("nonleaf stale after address fence", 1, 0, 0x40000010ull, satp, 950, 960, 0, 0, 0x1200010ull, SZ_2M);
  expect_check("nonleaf new after address fence", 1, 0, 0x40000010ull, satp, 950, 960, 1, 13, 0, 0);
  ist_model_fence_done(0, FI_SFENCE_VMA, 0, 0, 1, 7, 1000);
  expect_check("nonleaf after asid fence", 0, 0, 0x40000010ull, satp, 1050, 1060, 0, 0, 0x1200010ull, SZ_2M);

  // PMP changes need a full fence
  ist_model_pmp_write(0, 0, 0, 0, 1100);
  expect_check("pmp old allowed", 1, 0, va, satp, 1150, 1160, 0, 0, 0x400000ull, SZ_4K);
  expect_check("pmp new allowed", 1, 0, va, satp, 1150, 1160, 1, 5, 0, 0);
  ist_model_fence_done(0, FI_SFENCE_VMA, 1, va, 0, 0, 1200);
  expect_check("pmp old after address fence", 1, 0, va, satp, 1250, 1260, 0, 0, 0x400000ull, SZ_4K);
  ist_model_fence_done(0, FI_SFENCE_VMA, 0, 0, 0, 0, 1300);
  expect_check("pmp old after full fence", 0, 0, va, satp, 1350, 1360, 0, 0, 0x400000ull, SZ_4K);
  expect_check("pmp denial after full fence", 1, 0, va, satp, 1350, 1360, 1, 5, 0, 0);
  expect_check("fault pa must be zero", 0, 0, va, satp, 1350, 1360, 1, 5, 0x400000ull, 0);

  // A block reset covers everything
  pmp_open(0, 1400);
  ist_mem_write(slot, pte_of(0x500, LEAF_RWX | PTE_G), 1410);
  ist_model_block_reset(1500);
  expect_check("reset drops old", 0, 0, va, satp, 1550, 1560, 0, 0, 0x400000ull, SZ_4K);
  expect_check("reset new", 1, 0, va, satp, 1550, 1560, 0, 0, 0x500000ull, SZ_4K);
}

// Broadcast commands bind every core from the cycle of their completion, for requests
// accepted before them as well
static void test_broadcast(void) {
  uint64_t root;
  uint64_t satp;
  uint64_t slot;
  uint64_t va = 0x5a3000ull;

  ist_model_clear();
  pmp_open(0, 0);
  pmp_open(3, 0);
  root = ist_pt_alloc(0);
  satp = SV39 | (4ull << 44) | (root >> 12);
  slot = ist_pt_map(root, 3, va, 0, pte_of(0x100, LEAF_RWX), 0);
  ist_mem_write(slot, pte_of(0x200, LEAF_RWX), 100);

  ist_model_broadcast(0, 1, va, 1, 4, 150, 180);
  expect_check("answer before completion old", 1, 0, va, satp, 120, 179, 0, 0, 0x100000ull, SZ_4K);
  expect_check("answer at completion old", 0, 0, va, satp, 120, 180, 0, 0, 0x100000ull, SZ_4K);
  expect_check("early request answered late old", 0, 0, va, satp, 120, 900, 0, 0, 0x100000ull, SZ_4K);
  expect_check("early request answered late new", 1, 0, va, satp, 120, 900, 0, 0, 0x200000ull, SZ_4K);
  expect_check("every core bound", 0, 3, va, satp, 120, 900, 0, 0, 0x100000ull, SZ_4K);

  // PTE reads after the command write, even before its completion, are fine
  ist_mem_write(slot, pte_of(0x300, LEAF_RWX), 160);
  expect_check("read between write and completion", 1, 0, va, satp, 200, 900, 0, 0, 0x200000ull, SZ_4K);
  expect_check("latest", 1, 0, va, satp, 200, 900, 0, 0, 0x300000ull, SZ_4K);

  // Other ASIDs, other pages and the H forms cover nothing here
  ist_mem_write(slot, pte_of(0x400, LEAF_RWX), 1000);
  ist_model_broadcast(0, 1, va, 1, 5, 1050, 1080);
  ist_model_broadcast(0, 1, va + 0x1000, 0, 0, 1100, 1130);
  ist_model_broadcast(1, 1, va, 1, 4, 1150, 1180);
  ist_model_broadcast(2, 0, 0, 0, 0, 1200, 1230);
  expect_check("uncovered broadcasts", 1, 0, va, satp, 1300, 1400, 0, 0, 0x300000ull, SZ_4K);
  ist_model_broadcast(0, 0, 0, 1, 4, 1500, 1800);
  expect_check("asid broadcast", 0, 0, va, satp, 1300, 1900, 0, 0, 0x300000ull, SZ_4K);
  expect_check("asid broadcast new", 1, 0, va, satp, 1300, 1900, 0, 0, 0x400000ull, SZ_4K);
}

// A NAPOT leaf cached from one region of its range answers the others
static void test_napot_sibling(void) {
  uint64_t root;
  uint64_t satp;
  uint64_t va = 0x7700000ull;
  int j;

  ist_model_clear();
  pmp_open(0, 0);
  root = ist_pt_alloc(0);
  satp = SV39 | (3ull << 44) | (root >> 12);
  for (j = 0; j < 16; j++) ist_pt_map(root, 3, va + (uint64_t)j * 0x1000, 0, pte_of(0x4448, LEAF_RWX | PTE_N), 0);
  ist_mem_set_err(ist_pt_slot(root, 3, va + 0x5000, 0, 0), RESP_SLVERR, 0);
  expect_check("napot region with a bus error, own read", 1, 0, va + 0x5010, satp, 100, 200, 1, 5, 0, 0);
  expect_check("napot region with a bus error, from a sibling", 1, 0, va + 0x5010, satp, 100, 200, 0, 0,
               0x4445010ull, SZ_64K);
  expect_check("napot sibling gives the right offset only", 0, 0, va + 0x5010, satp, 100, 200, 0, 0, 0x4440010ull,
               SZ_64K);
  expect_check("4k translation never", 0, 0, va + 0x5010, satp, 100, 200, 0, 0, 0x4445010ull, SZ_4K);
}

int main(void) {
  test_sizes();
  test_faults();
  test_ordering();
  test_broadcast();
  test_napot_sibling();
  printf("%d checks, %d failed\n", checks, failures);
  return failures ? 1 : 0;
}
