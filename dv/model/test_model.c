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
  expect_check("old accepted with the done", 0, 0, va, satp, 300, 360, 0, 0, 0x100000ull, SZ_4K);
  expect_check("new accepted with the done", 1, 0, va, satp, 300, 360, 0, 0, 0x200000ull, SZ_4K);
  expect_check("old accepted before the done", 1, 0, va, satp, 299, 360, 0, 0, 0x100000ull, SZ_4K);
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

// IOMMU commands bind from their completion with reads after their acceptance, and a
// reserved form completes with an error and covers nothing
static void test_iommu(void) {
  uint64_t root;
  uint64_t satp;
  uint64_t slot;
  uint64_t va = 0x7b2000ull;

  ist_model_clear();
  pmp_open(0, 0);
  root = ist_pt_alloc(0);
  satp = SV39 | (4ull << 44) | (root >> 12);
  slot = ist_pt_map(root, 3, va, 0, pte_of(0x100, LEAF_RWX), 0);
  ist_mem_write(slot, pte_of(0x200, LEAF_RWX), 100);

  checks++;
  if (ist_model_iommu_done(3, 1, va, 0, 0, 0, 0, 110, 130) != IOMMU_BAD_FORM) {
    failures++;
    printf("FAIL reserved form status\n");
  }
  expect_check("reserved form covers nothing", 1, 0, va, satp, 90, 200, 0, 0, 0x100000ull, SZ_4K);
  checks++;
  if (ist_model_iommu_done(0, 1, va, 1, 4, 0, 0, 150, 180) != IOMMU_OK) {
    failures++;
    printf("FAIL address command status\n");
  }
  expect_check("old before completion", 1, 0, va, satp, 90, 179, 0, 0, 0x100000ull, SZ_4K);
  expect_check("old at completion", 0, 0, va, satp, 90, 180, 0, 0, 0x100000ull, SZ_4K);
  expect_check("new at completion", 1, 0, va, satp, 90, 180, 0, 0, 0x200000ull, SZ_4K);
  ist_model_iommu_done(1, 1, va, 0, 0, 0, 0, 300, 320);
  ist_model_iommu_done(2, 0, 0, 0, 0, 0, 0, 330, 340);
  ist_mem_write(slot, pte_of(0x300, LEAF_RWX), 350);
  ist_model_iommu_done(1, 0, 0, 0, 0, 0, 0, 360, 380);
  expect_check("guest forms leave first-stage entries", 1, 0, va, satp, 200, 400, 0, 0, 0x200000ull, SZ_4K);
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

  // A remap fenced region by region: an unfenced sibling may still give the old leaf
  for (j = 0; j < 16; j++) ist_mem_write(ist_pt_slot(root, 3, va + (uint64_t)j * 0x1000, 0, 0),
                                         pte_of(0x5558, LEAF_RWX | PTE_N), 300);
  ist_model_fence_done(0, FI_SFENCE_VMA, 1, va + 0x2000, 0, 0, 310);
  expect_check("fenced region, old leaf of an unfenced sibling", 1, 0, va + 0x2010, satp, 320, 330, 0, 0,
               0x4442010ull, SZ_64K);
  for (j = 0; j < 16; j++) ist_model_fence_done(0, FI_SFENCE_VMA, 1, va + (uint64_t)j * 0x1000, 0, 0, 400 + j);
  expect_check("every region fenced, old leaf gone", 0, 0, va + 0x2010, satp, 450, 460, 0, 0, 0x4442010ull, SZ_64K);
  expect_check("every region fenced, new leaf", 1, 0, va + 0x2010, satp, 450, 460, 0, 0, 0x5552010ull, SZ_64K);
}

// Two-stage checks. Expected addresses are composed from the page bases by hand.

#define GSTATUS (ST_M_PBMTE | ST_H_PBMTE)
#define G_LEAF (PTE_V | PTE_R | PTE_W | PTE_X | PTE_U | PTE_A | PTE_D)

static const uint64_t span_of_size[] = {0x1000ull, 0x10000ull, 0x200000ull, 0x40000000ull, 0x8000000000ull};
static const int level_of_size[] = {0, 0, 1, 2, 3};

static int v_status = GSTATUS;

static void expect_v(const char *name, uint64_t va, int access, int priv, uint64_t vsatp, uint64_t hgatp, int status,
                     uint64_t pa, int size, int pbmt) {
  ist_result_t r;
  ist_model_translate_full(0, va, access, priv, 1, 0, vsatp, hgatp, status, 1000000, &r);
  checks++;
  if (r.fault || r.pa != pa || r.size != size || r.pbmt != pbmt || r.gpa || r.implicit_access || r.implicit_write) {
    failures++;
    printf("FAIL %s: fault %d cause %d pa %llx size %d pbmt %d gpa %llx, expected pa %llx size %d pbmt %d\n", name,
           r.fault, r.cause, (unsigned long long)r.pa, r.size, r.pbmt, (unsigned long long)r.gpa,
           (unsigned long long)pa, size, pbmt);
  }
}

static void expect_vfault(const char *name, uint64_t va, int access, int priv, uint64_t vsatp, uint64_t hgatp,
                          int status, int cause, uint64_t gpa, int implicit_access, int implicit_write) {
  ist_result_t r;
  ist_model_translate_full(0, va, access, priv, 1, 0, vsatp, hgatp, status, 1000000, &r);
  checks++;
  if (!r.fault || r.cause != cause || r.pa || r.gpa != gpa || r.implicit_access != implicit_access ||
      r.implicit_write != implicit_write) {
    failures++;
    printf("FAIL %s: fault %d cause %d pa %llx gpa %llx implicit %d write %d, expected cause %d gpa %llx implicit %d "
           "write %d\n",
           name, r.fault, r.cause, (unsigned long long)r.pa, (unsigned long long)r.gpa, r.implicit_access,
           r.implicit_write, cause, (unsigned long long)gpa, implicit_access, implicit_write);
  }
}

static void expect_vcheck(const char *name, int want_ok, uint64_t va, uint64_t vsatp, uint64_t hgatp, uint64_t accept,
                          uint64_t resp, int fault, int cause, uint64_t pa, int size, uint64_t gpa) {
  int bad = ist_model_check_full(0, va, ACC_LOAD, PRIV_S, 1, 0, vsatp, hgatp, GSTATUS, accept, resp, fault, cause, pa,
                                 size, 0, gpa, 0, 0);
  checks++;
  if (bad == want_ok) {
    failures++;
    printf("FAIL %s: check %s, %s\n", name, bad ? "rejected" : "accepted", ist_model_message());
  }
}

// A leaf PTE of the given size at a page base
static uint64_t leaf_of(uint64_t base, int size, uint64_t flags) {
  uint64_t ppn = base >> 12;
  if (size == SZ_64K) return pte_of(ppn | 0x8, flags | PTE_N);
  return pte_of(ppn, flags);
}

// A G leaf at its page; a NAPOT leaf fills all sixteen slots
static void g_map(uint64_t groot, int levels, uint64_t gpage, int size, uint64_t base) {
  int j;
  if (size != SZ_64K) {
    ist_gpt_map(groot, levels, gpage, level_of_size[size], leaf_of(base, size, G_LEAF), 0);
    return;
  }
  for (j = 0; j < 16; j++) ist_gpt_map(groot, levels, gpage + (uint64_t)j * 4096, 0, leaf_of(base, size, G_LEAF), 0);
}

// Every VS leaf size over every G leaf size, for one pair of modes
static void sizes_for_modes(int levels) {
  uint64_t groot;
  uint64_t vroot;
  uint64_t hgatp;
  uint64_t vsatp;
  int top = levels == 4 ? SZ_512G : SZ_1G;
  uint64_t region = levels == 4 ? 0x8000000000ull : 0x40000000ull;
  int k = 0;
  int s;
  int g;

  ist_model_clear();
  pmp_open(0, 0);
  if (levels == 4) ist_guest_set_pool(0x3f00000000000ull, 0x3f00100000000ull);
  groot = ist_pt_alloc_root(1, 0);
  hgatp = ((uint64_t)(levels == 4 ? 9 : 8) << 60) | (0x2a5ull << 44) | (groot >> 12);
  vroot = ist_guest_alloc(groot, levels, 0);
  vsatp = ((uint64_t)(levels == 4 ? 9 : 8) << 60) | (0x31ull << 44) | (vroot >> 12);

  for (s = SZ_4K; s <= top; s++) {
    for (g = SZ_4K; g <= top; g++) {
      char name[64];
      uint64_t va = (uint64_t)(k + 1) * region;
      uint64_t gpa_base = (uint64_t)(k + 1) * region;
      uint64_t hpa_base = (uint64_t)(k + 1) * 0x8000000000ull;
      uint64_t offset = 0x5a5a5a5a5a5ull & (span_of_size[s] - 1);
      uint64_t gpa = gpa_base + offset;
      uint64_t gpage = gpa & ~(span_of_size[g] - 1);
      uint64_t pa = hpa_base + (gpa & (span_of_size[g] - 1));
      int eff = s < g ? s : g;
      ist_vpt_map(vroot, levels, groot, levels, va + offset, level_of_size[s], leaf_of(gpa_base, s, LEAF_RWX), 0);
      g_map(groot, levels, gpage, g, hpa_base);
      snprintf(name, sizeof(name), "two-stage sv%d vs %d g %d", levels == 4 ? 48 : 39, s, g);
      expect_v(name, va + offset, ACC_LOAD, PRIV_S, vsatp, hgatp, v_status, pa, eff, 0);
      snprintf(name, sizeof(name), "two-stage sv%d vs %d g %d fetch", levels == 4 ? 48 : 39, s, g);
      expect_v(name, va + offset, ACC_FETCH, PRIV_S, vsatp, hgatp, v_status, pa, eff, 0);
      k++;
    }
  }

  // vsatp Bare: the VA is the GPA
  for (g = SZ_4K; g <= top; g++) {
    char name[64];
    uint64_t gpa = (uint64_t)(k + 1) * region + (0x123456789abull & (span_of_size[g] - 1));
    uint64_t hpa_base = (uint64_t)(k + 1) * 0x8000000000ull;
    g_map(groot, levels, gpa & ~(span_of_size[g] - 1), g, hpa_base);
    snprintf(name, sizeof(name), "vsatp bare sv%dx4 g %d", levels == 4 ? 48 : 39, g);
    expect_v(name, gpa, ACC_STORE, PRIV_U, 0, hgatp, v_status, hpa_base + (gpa & (span_of_size[g] - 1)), g, 0);
    k++;
  }

  // hgatp Bare: the GPA is the physical address
  for (s = SZ_4K; s <= top; s++) {
    char name[64];
    uint64_t root = ist_pt_alloc(0);
    uint64_t va = (uint64_t)(k + 1) * region + (0x2468ace0246ull & (span_of_size[s] - 1));
    uint64_t base = (uint64_t)(k + 1) * 0x8000000000ull;
    uint64_t satp_bare_g = ((uint64_t)(levels == 4 ? 9 : 8) << 60) | (0x31ull << 44) | (root >> 12);
    ist_pt_map(root, levels, va, level_of_size[s], leaf_of(base, s, LEAF_RWX), 0);
    snprintf(name, sizeof(name), "hgatp bare sv%d vs %d", levels == 4 ? 48 : 39, s);
    expect_v(name, va, ACC_LOAD, PRIV_S, satp_bare_g, 0x2a5ull << 44, v_status,
             base + (va & (span_of_size[s] - 1)), s, 0);
    k++;
  }

  // Both Bare
  expect_v("both bare", 0x12345678ull, ACC_LOAD, PRIV_S, 0, 0, v_status, 0x12345678ull, SZ_4K, 0);
  expect_vfault("both bare high bits", 0x0100000000000000ull, ACC_STORE, PRIV_S, 0, 0, v_status, 7, 0, 0, 0);
}

static void test_two_stage_sizes(void) {
  sizes_for_modes(3);
  sizes_for_modes(4);
}

static void test_guest_faults(void) {
  uint64_t groot;
  uint64_t vroot;
  uint64_t hgatp;
  uint64_t vsatp;
  uint64_t va;
  uint64_t gpa;
  uint64_t table;
  uint64_t gslot;

  ist_model_clear();
  pmp_open(0, 0);
  groot = ist_pt_alloc_root(1, 0);
  hgatp = (8ull << 60) | (7ull << 44) | (groot >> 12);
  vroot = ist_guest_alloc(groot, 3, 0);
  vsatp = (8ull << 60) | (3ull << 44) | (vroot >> 12);
  checks++;
  if (vroot != 0x1c000000000ull) {
    failures++;
    printf("FAIL guest pool: root at GPA %llx\n", (unsigned long long)vroot);
  }

  // Final GPA not mapped in the G-stage, reported exactly
  va = 0x40001234ull;
  ist_vpt_map(vroot, 3, groot, 3, va, 0, pte_of(0x5000, LEAF_RWX), 0);
  expect_vfault("final gpa unmapped load", va, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS, 21, 0x5000234ull, 0, 0);
  expect_vfault("final gpa unmapped fetch", va, ACC_FETCH, PRIV_S, vsatp, hgatp, GSTATUS, 20, 0x5000234ull, 0, 0);
  expect_vfault("final gpa unmapped store", va, ACC_STORE, PRIV_S, vsatp, hgatp, GSTATUS, 23, 0x5000234ull, 0, 0);
  expect_vfault("final gpa unmapped amo from VU", va, ACC_AMO, PRIV_U, vsatp, hgatp, GSTATUS, 15, 0, 0, 0);
  expect_vfault("final gpa unmapped hlvx", va, ACC_HLVX, PRIV_S, vsatp, hgatp, GSTATUS, 21, 0x5000234ull, 0, 0);

  // G leaf permissions on the final GPA, all checked as U-mode
  gslot = ist_gpt_map(groot, 3, 0x5000000ull, 0, pte_of(0x777, G_LEAF & ~PTE_U), 0);
  expect_vfault("g leaf without U", va, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS, 21, 0x5000234ull, 0, 0);
  ist_mem_write(gslot, pte_of(0x777, PTE_V | PTE_R | PTE_U | PTE_A | PTE_D), 0);
  expect_v("g read-only load", va, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS, 0x777234ull, SZ_4K, 0);
  expect_vfault("g read-only store", va, ACC_STORE, PRIV_S, vsatp, hgatp, GSTATUS, 23, 0x5000234ull, 0, 0);
  expect_vfault("g read-only fetch", va, ACC_FETCH, PRIV_S, vsatp, hgatp, GSTATUS, 20, 0x5000234ull, 0, 0);
  expect_vfault("g read-only hlvx", va, ACC_HLVX, PRIV_S, vsatp, hgatp, GSTATUS, 21, 0x5000234ull, 0, 0);
  ist_mem_write(gslot, pte_of(0x777, PTE_V | PTE_X | PTE_U | PTE_A), 0);
  expect_vfault("g execute-only load", va, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS, 21, 0x5000234ull, 0, 0);
  expect_v("g execute-only load with mstatus.MXR", va, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS | ST_MXR, 0x777234ull,
           SZ_4K, 0);
  expect_vfault("g execute-only load with vsstatus.MXR", va, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS | ST_VMXR, 21,
                0x5000234ull, 0, 0);
  expect_v("g execute-only hlvx", va, ACC_HLVX, PRIV_S, vsatp, hgatp, GSTATUS, 0x777234ull, SZ_4K, 0);
  ist_mem_write(gslot, pte_of(0x777, G_LEAF & ~PTE_A), 0);
  expect_vfault("g leaf A clear", va, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS, 21, 0x5000234ull, 0, 0);
  ist_mem_write(gslot, pte_of(0x777, G_LEAF & ~PTE_D), 0);
  expect_v("g leaf D clear load", va, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS, 0x777234ull, SZ_4K, 0);
  expect_vfault("g leaf D clear store", va, ACC_STORE, PRIV_S, vsatp, hgatp, GSTATUS, 23, 0x5000234ull, 0, 0);

  // G-stage encodings
  ist_mem_write(gslot, pte_of(0x777, G_LEAF) | (1ull << 60), 0);
  expect_vfault("g reserved bit", va, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS, 21, 0x5000234ull, 0, 0);
  ist_mem_write(gslot, pte_of(0x777, G_LEAF) | (1ull << PTE_PBMT_SHIFT), 0);
  expect_vfault("g pbmt without menvcfg.PBMTE", va, ACC_LOAD, PRIV_S, vsatp, hgatp, ST_H_PBMTE, 21, 0x5000234ull, 0,
                0);
  expect_v("g pbmt passes", va, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS, 0x777234ull, SZ_4K, 1);
  ist_mem_write(gslot, pte_of(0x777, G_LEAF) | (3ull << PTE_PBMT_SHIFT), 0);
  expect_vfault("g pbmt 3", va, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS, 21, 0x5000234ull, 0, 0);
  ist_mem_write(gslot, pte_of(0x774, G_LEAF | PTE_N), 0);
  expect_vfault("g napot bad ppn", va, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS, 21, 0x5000234ull, 0, 0);
  ist_mem_write(gslot, pte_of(0x778, G_LEAF | PTE_N), 0);
  expect_v("g napot", va, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS, 0x770234ull, SZ_4K, 0);
  ist_mem_write(gslot, 0, 0);
  ist_mem_write(ist_gpt_slot(groot, 3, 0x5000000ull, 1, 0), pte_of(0x1001, G_LEAF), 0);
  expect_vfault("g misaligned 2m", va, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS, 21, 0x5000234ull, 0, 0);
  ist_mem_write(ist_gpt_slot(groot, 3, 0x5000000ull, 1, 0), pte_of(0x1000, G_LEAF), 0);
  expect_v("g 2m", va, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS, 0x1000234ull, SZ_4K, 0);
  ist_mem_write(ist_gpt_slot(groot, 3, 0x5000000ull, 2, 0), pte_of(ist_pt_alloc(0) >> 12, PTE_V | PTE_A), 0);
  expect_vfault("g nonleaf A", va, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS, 21, 0x5000234ull, 0, 0);

  // VS-stage faults come before the G-stage of the final GPA
  ist_vpt_map(vroot, 3, groot, 3, va, 0, pte_of(0x5000, LEAF_RWX & ~PTE_V), 0);
  expect_vfault("vs invalid before g", va, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS, 13, 0, 0, 0);
  ist_vpt_map(vroot, 3, groot, 3, va, 0, pte_of(0x5000, LEAF_RWX & ~PTE_A), 0);
  expect_vfault("vs A clear before g", va, ACC_STORE, PRIV_S, vsatp, hgatp, GSTATUS, 15, 0, 0, 0);

  // GPA wider than Sv39x4 allows
  ist_vpt_map(vroot, 3, groot, 3, va, 0, pte_of(0x20000005ull, LEAF_RWX), 0);
  expect_vfault("gpa bit 41", va, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS, 21, 0x20000005234ull, 0, 0);
  ist_vpt_map(vroot, 3, groot, 3, va, 0, pte_of(0x10000005ull, LEAF_RWX), 0);
  ist_gpt_map(groot, 3, 0x10000005000ull, 0, pte_of(0x999, G_LEAF), 0);
  expect_v("gpa bit 40 uses the wide root", va, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS, 0x999234ull, SZ_4K, 0);
  expect_vfault("vsatp bare gpa bit 41", 0x20000000010ull, ACC_LOAD, PRIV_S, 0, hgatp, GSTATUS, 21, 0, 0, 0);
  expect_vfault("vsatp bare va bits 63:56", 0xff00000000001000ull, ACC_STORE, PRIV_U, 0, hgatp, GSTATUS, 23, 0, 0, 0);
  expect_v("vsatp bare gpa bit 40", 0x10000005678ull, ACC_FETCH, PRIV_S, 0, hgatp, GSTATUS, 0x999678ull, SZ_4K, 0);

  // Implicit accesses: the root table page itself
  ist_vpt_map(vroot, 3, groot, 3, va, 0, pte_of(0x10000005ull, LEAF_RWX), 0);
  gslot = ist_gpt_slot(groot, 3, vroot, 0, 0);
  gpa = vroot + ((va >> 30) & 0x1ff) * 8;
  ist_mem_write(gslot, 0, 0);
  expect_vfault("root table unmapped", va, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS, 21, gpa, 1, 0);
  expect_vfault("root table unmapped fetch", va, ACC_FETCH, PRIV_S, vsatp, hgatp, GSTATUS, 20, gpa, 1, 0);
  expect_vfault("root table unmapped store", va, ACC_STORE, PRIV_S, vsatp, hgatp, GSTATUS, 23, gpa, 1, 0);
  ist_mem_write(gslot, pte_of(0x10000, PTE_V | PTE_X | PTE_U | PTE_A), 0);
  expect_vfault("root table execute-only", va, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS, 21, gpa, 1, 0);
  expect_vfault("root table execute-only with MXR", va, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS | ST_MXR, 21, gpa, 1,
                0);
  table = ist_pt_alloc(0);
  ist_mem_write(gslot, pte_of(table >> 12, G_LEAF & ~PTE_U), 0);
  expect_vfault("root table without U", va, ACC_HLVX, PRIV_S, vsatp, hgatp, GSTATUS, 21, gpa, 1, 0);

  // A read-only table page is enough for reads, and its A bit matters
  ist_model_clear();
  pmp_open(0, 0);
  groot = ist_pt_alloc_root(1, 0);
  hgatp = (8ull << 60) | (7ull << 44) | (groot >> 12);
  vroot = ist_guest_alloc(groot, 3, 0);
  vsatp = (8ull << 60) | (3ull << 44) | (vroot >> 12);
  va = 0x7fff0000ull;
  ist_vpt_map(vroot, 3, groot, 3, va, 0, pte_of(0x6000, LEAF_RWX), 0);
  ist_gpt_map(groot, 3, 0x6000000ull, 0, pte_of(0x888, G_LEAF), 0);
  expect_v("walk through guest tables", va, ACC_STORE, PRIV_S, vsatp, hgatp, GSTATUS, 0x888000ull, SZ_4K, 0);
  table = ist_vpt_table_gpa(vroot, 3, groot, 3, va, 0);
  gslot = ist_gpt_slot(groot, 3, table, 0, 0);
  ist_mem_write(gslot, ist_mem_peek(gslot) & ~(PTE_W | PTE_D), 0);
  expect_v("read-only leaf table page", va, ACC_STORE, PRIV_S, vsatp, hgatp, GSTATUS, 0x888000ull, SZ_4K, 0);
  ist_mem_write(gslot, ist_mem_peek(gslot) & ~PTE_A, 0);
  gpa = table + ((va >> 12) & 0x1ff) * 8;
  expect_vfault("leaf table page A clear", va, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS, 21, gpa, 1, 0);
  ist_mem_write(gslot, pte_of(ist_mem_peek(gslot) >> PTE_PPN_SHIFT, PTE_V | PTE_X | PTE_U | PTE_A), 0);
  expect_vfault("execute-only leaf table page", va, ACC_FETCH, PRIV_S, vsatp, hgatp, GSTATUS, 20, gpa, 1, 0);
  expect_vfault("execute-only leaf table page with MXR", va, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS | ST_MXR, 21,
                gpa, 1, 0);
  ist_mem_write(gslot, 0, 0);
  expect_vfault("leaf table page unmapped", va, ACC_STORE, PRIV_U, vsatp, hgatp, GSTATUS, 23, gpa, 1, 0);

  // PMP denies a G-stage table read: an access fault, without a GPA
  ist_model_pmp_write(0, 0, 0x08 | 1, groot >> 2, 0);
  ist_model_pmp_write(0, 1, 0x08 | 0, (groot + 0x4000) >> 2, 0);
  ist_model_pmp_write(0, 2, 0x18 | 1, (1ull << 54) - 1, 0);
  expect_vfault("pmp on g root", va, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS, 5, 0, 0, 0);

  // SUM and MXR of the guest
  ist_model_clear();
  pmp_open(0, 0);
  groot = ist_pt_alloc_root(1, 0);
  hgatp = (8ull << 60) | (7ull << 44) | (groot >> 12);
  vroot = ist_guest_alloc(groot, 3, 0);
  vsatp = (8ull << 60) | (3ull << 44) | (vroot >> 12);
  ist_gpt_map(groot, 3, 0x7000000ull, 1, pte_of(0x200, G_LEAF), 0);
  ist_vpt_map(vroot, 3, groot, 3, 0x1000ull, 0, pte_of(0x7000, LEAF_RWX | PTE_U), 0);
  expect_vfault("vs U page, HS SUM only", 0x1000ull, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS | ST_SUM, 13, 0, 0, 0);
  expect_v("vs U page, vsstatus.SUM", 0x1000ull, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS | ST_VSUM, 0x200000ull, SZ_4K,
           0);
  expect_v("vs U page from VU", 0x1000ull, ACC_LOAD, PRIV_U, vsatp, hgatp, GSTATUS, 0x200000ull, SZ_4K, 0);
  ist_vpt_map(vroot, 3, groot, 3, 0x2000ull, 0, pte_of(0x7001, PTE_V | PTE_X | PTE_A), 0);
  expect_vfault("vs execute-only", 0x2000ull, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS, 13, 0, 0, 0);
  expect_v("vs execute-only with vsstatus.MXR", 0x2000ull, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS | ST_VMXR,
           0x201000ull, SZ_4K, 0);
  expect_v("vs execute-only with mstatus.MXR", 0x2000ull, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS | ST_MXR,
           0x201000ull, SZ_4K, 0);

  // PBMT of both stages, VS first, with henvcfg.PBMTE for the VS-stage
  ist_vpt_map(vroot, 3, groot, 3, 0x3000ull, 0, pte_of(0x7002, LEAF_RWX) | (2ull << PTE_PBMT_SHIFT), 0);
  expect_v("vs pbmt", 0x3000ull, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS, 0x202000ull, SZ_4K, 2);
  expect_vfault("vs pbmt without henvcfg.PBMTE", 0x3000ull, ACC_LOAD, PRIV_S, vsatp, hgatp, ST_M_PBMTE, 13, 0, 0, 0);
  ist_gpt_map(groot, 3, 0x7200000ull, 1, pte_of(0x400, G_LEAF) | (1ull << PTE_PBMT_SHIFT), 0);
  ist_vpt_map(vroot, 3, groot, 3, 0x4000ull, 0, pte_of(0x7203, LEAF_RWX), 0);
  expect_v("g pbmt under vs zero", 0x4000ull, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS, 0x403000ull, SZ_4K, 1);
  ist_vpt_map(vroot, 3, groot, 3, 0x5000ull, 0, pte_of(0x7204, LEAF_RWX) | (2ull << PTE_PBMT_SHIFT), 0);
  expect_v("vs pbmt overrides g", 0x5000ull, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS, 0x404000ull, SZ_4K, 2);
  expect_v("g pbmt with vs pbmt off", 0x4000ull, ACC_LOAD, PRIV_S, vsatp, hgatp, ST_M_PBMTE, 0x403000ull, SZ_4K, 1);

  // Sv48x4 width
  ist_model_clear();
  pmp_open(0, 0);
  groot = ist_pt_alloc_root(1, 0);
  hgatp = (9ull << 60) | (7ull << 44) | (groot >> 12);
  ist_gpt_map(groot, 4, 0x3000000000000ull, 3, pte_of(0x8000000, G_LEAF), 0);
  expect_v("sv48x4 gpa bit 49", 0x3000000001234ull, ACC_LOAD, PRIV_S, 0, hgatp, GSTATUS, 0x8000001234ull, SZ_512G,
           0);
  expect_vfault("sv48x4 gpa bit 50", 0x4000000001234ull, ACC_LOAD, PRIV_S, 0, hgatp, GSTATUS, 21, 0, 0, 0);
}

// Svadu order: each G leaf of a VS table page gets A as it is used, the G leaf of the
// leaf's table page gets D, then the VS leaf, then the G leaf of the final GPA
static void test_svadu_order(void) {
  uint64_t groot;
  uint64_t vroot;
  uint64_t hgatp;
  uint64_t vsatp;
  uint64_t va = 0x80123000ull;
  uint64_t gleaf[3];
  uint64_t vleaf;
  uint64_t fleaf;
  uint64_t expect_addr[6];
  int status = GSTATUS | ST_M_ADUE | ST_H_ADUE;
  ist_ad_update_t u;
  int i;

  ist_model_clear();
  ist_model_pmp_write(0, 0, 0x18 | 3, (1ull << 54) - 1, 0);
  groot = ist_pt_alloc_root(1, 0);
  hgatp = (8ull << 60) | (9ull << 44) | (groot >> 12);
  vroot = ist_guest_alloc(groot, 3, 0);
  vsatp = (8ull << 60) | (4ull << 44) | (vroot >> 12);
  vleaf = ist_vpt_map(vroot, 3, groot, 3, va, 0, pte_of(0x9000, PTE_V | PTE_R | PTE_W), 0);
  fleaf = ist_gpt_map(groot, 3, 0x9000000ull, 0, pte_of(0xabc, PTE_V | PTE_R | PTE_W | PTE_U), 0);
  for (i = 0; i < 3; i++) {
    uint64_t table = ist_vpt_table_gpa(vroot, 3, groot, 3, va, 2 - i);
    gleaf[i] = ist_gpt_slot(groot, 3, table, 0, 0);
    ist_mem_write(gleaf[i], ist_mem_peek(gleaf[i]) & ~(PTE_A | PTE_D), 0);
  }

  // Svade first: the G leaf of the root table page has A clear
  expect_vfault("svade table page A", va, ACC_STORE, PRIV_S, vsatp, hgatp, status, 23, vroot + 2 * 8, 1, 0);

  ist_model_set_svadu(1);
  expect_v("svadu store", va, ACC_STORE, PRIV_S, vsatp, hgatp, status, 0xabc000ull, SZ_4K, 0);
  expect_addr[0] = gleaf[0];
  expect_addr[1] = gleaf[1];
  expect_addr[2] = gleaf[2];
  expect_addr[3] = gleaf[2];
  expect_addr[4] = vleaf;
  expect_addr[5] = fleaf;
  checks++;
  if (ist_model_ad_count() != 6) {
    failures++;
    printf("FAIL svadu order: %d updates, expected 6\n", ist_model_ad_count());
  }
  for (i = 0; i < 6 && i < ist_model_ad_count(); i++) {
    ist_model_ad_get(i, &u);
    checks++;
    if (u.addr != expect_addr[i]) {
      failures++;
      printf("FAIL svadu order: update %d at %llx, expected %llx\n", i, (unsigned long long)u.addr,
             (unsigned long long)expect_addr[i]);
    }
  }
  ist_model_ad_get(3, &u);
  checks++;
  if ((u.new_pte & (PTE_A | PTE_D)) != (PTE_A | PTE_D) || (u.old_pte & PTE_D)) {
    failures++;
    printf("FAIL svadu order: table page D update %llx to %llx\n", (unsigned long long)u.old_pte,
           (unsigned long long)u.new_pte);
  }
  ist_model_ad_get(4, &u);
  checks++;
  if (u.new_pte != (pte_of(0x9000, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D))) {
    failures++;
    printf("FAIL svadu order: VS leaf update to %llx\n", (unsigned long long)u.new_pte);
  }
  ist_model_apply_ad(10);
  expect_v("svadu after updates", va, ACC_STORE, PRIV_S, vsatp, hgatp, status, 0xabc000ull, SZ_4K, 0);
  checks++;
  if (ist_model_ad_count() != 0) {
    failures++;
    printf("FAIL svadu: %d updates after they were written\n", ist_model_ad_count());
  }

  // A read-only table page stops the VS leaf update as an implicit write
  ist_mem_write(vleaf, pte_of(0x9000, PTE_V | PTE_R | PTE_W | PTE_A), 20);
  ist_mem_write(gleaf[2], ist_mem_peek(gleaf[2]) & ~PTE_W, 20);
  expect_vfault("svadu read-only table page", va, ACC_STORE, PRIV_S, vsatp, hgatp, status, 23,
                ist_vpt_table_gpa(vroot, 3, groot, 3, va, 0) + ((va >> 12) & 0x1ff) * 8, 1, 1);
  expect_v("svadu read-only table page load", va, ACC_LOAD, PRIV_S, vsatp, hgatp, status, 0xabc000ull, SZ_4K, 0);

  // Only menvcfg.ADUE: G-stage updated, VS-stage Svade
  ist_mem_write(vleaf, pte_of(0x9000, PTE_V | PTE_R | PTE_W), 30);
  expect_vfault("g-only svadu", va, ACC_LOAD, PRIV_S, vsatp, hgatp, GSTATUS | ST_M_ADUE, 13, 0, 0, 0);
  ist_model_set_svadu(0);
}

// Fences of the two stages, each covering its own items
static void test_two_stage_fences(void) {
  uint64_t groot;
  uint64_t vroot;
  uint64_t hgatp;
  uint64_t vsatp;
  uint64_t va = 0x123000ull;
  uint64_t vleaf;
  uint64_t gleaf;

  ist_model_clear();
  pmp_open(0, 0);
  groot = ist_pt_alloc_root(1, 0);
  hgatp = (8ull << 60) | (5ull << 44) | (groot >> 12);
  vroot = ist_guest_alloc(groot, 3, 0);
  vsatp = (8ull << 60) | (6ull << 44) | (vroot >> 12);
  vleaf = ist_vpt_map(vroot, 3, groot, 3, va, 0, pte_of(0x3000, LEAF_RWX), 0);
  gleaf = ist_gpt_map(groot, 3, 0x3000000ull, 0, pte_of(0x100, G_LEAF), 0);
  ist_gpt_map(groot, 3, 0x4000000ull, 0, pte_of(0x200, G_LEAF), 0);

  // VS leaf change: HFENCE.VVMA of the VMID, never HFENCE.GVMA or SFENCE.VMA
  ist_mem_write(vleaf, pte_of(0x4000, LEAF_RWX), 100);
  ist_model_fence_done_vmid(0, FI_HFENCE_GVMA, 0, 0, 0, 0, 0, 0, 110);
  ist_model_fence_done_vmid(0, FI_SFENCE_VMA, 0, 0, 0, 0, 0, 0, 120);
  ist_model_fence_done_vmid(0, FI_HFENCE_VVMA, 1, va, 1, 6, 1, 4, 130);
  expect_vcheck("vs old after other fences", 1, va, vsatp, hgatp, 150, 160, 0, 0, 0x100000ull, SZ_4K, 0);
  ist_model_fence_done_vmid(0, FI_HFENCE_VVMA, 1, va, 1, 6, 1, 5, 200);
  expect_vcheck("vs old after vvma", 0, va, vsatp, hgatp, 250, 260, 0, 0, 0x100000ull, SZ_4K, 0);
  expect_vcheck("vs new after vvma", 1, va, vsatp, hgatp, 250, 260, 0, 0, 0x200000ull, SZ_4K, 0);

  // G leaf change: HFENCE.GVMA of the GPA itself
  ist_mem_write(ist_gpt_slot(groot, 3, 0x4000000ull, 0, 0), pte_of(0x300, G_LEAF), 300);
  ist_model_fence_done_vmid(0, FI_HFENCE_VVMA, 0, 0, 0, 0, 0, 0, 310);
  ist_model_fence_done_vmid(0, FI_HFENCE_GVMA, 1, 0x3000000ull, 0, 0, 1, 5, 320);
  ist_model_fence_done_vmid(0, FI_HFENCE_GVMA, 1, 0x4000000ull, 0, 0, 1, 6, 330);
  expect_vcheck("g old after other fences", 1, va, vsatp, hgatp, 350, 360, 0, 0, 0x200000ull, SZ_4K, 0);
  ist_model_fence_done_vmid(0, FI_HFENCE_GVMA, 1, 0x4000000ull, 0, 0, 1, 5, 400);
  expect_vcheck("g old after gvma", 0, va, vsatp, hgatp, 450, 460, 0, 0, 0x200000ull, SZ_4K, 0);
  expect_vcheck("g new after gvma", 1, va, vsatp, hgatp, 450, 460, 0, 0, 0x300000ull, SZ_4K, 0);

  // A G leaf removed, with HINVAL.GVMA queued until SFENCE.INVAL.IR
  ist_mem_write(ist_gpt_slot(groot, 3, 0x4000000ull, 0, 0), 0, 500);
  ist_model_fence_done_vmid(0, FI_HINVAL_GVMA, 1, 0x4000000ull, 0, 0, 1, 5, 510);
  expect_vcheck("hinval queued", 1, va, vsatp, hgatp, 550, 560, 0, 0, 0x300000ull, SZ_4K, 0);
  expect_vcheck("hinval queued fault", 1, va, vsatp, hgatp, 550, 560, 1, 21, 0, 0, 0x4000000ull);
  ist_model_fence_done_vmid(0, FI_SFENCE_INVAL_IR, 0, 0, 0, 0, 0, 0, 600);
  expect_vcheck("hinval done", 0, va, vsatp, hgatp, 650, 660, 0, 0, 0x300000ull, SZ_4K, 0);
  expect_vcheck("hinval done fault", 1, va, vsatp, hgatp, 650, 660, 1, 21, 0, 0, 0x4000000ull);
  expect_vcheck("guest fault needs its gpa", 0, va, vsatp, hgatp, 650, 660, 1, 21, 0, 0, 0);

  // PMP for guests resynchronizes with HFENCE.GVMA x0, x0 only
  ist_mem_write(ist_gpt_slot(groot, 3, 0x4000000ull, 0, 0), pte_of(0x300, G_LEAF), 700);
  ist_model_fence_done_vmid(0, FI_HFENCE_GVMA, 0, 0, 0, 0, 0, 0, 710);
  ist_model_pmp_write(0, 0, 0, 0, 800);
  ist_model_fence_done_vmid(0, FI_SFENCE_VMA, 0, 0, 0, 0, 0, 0, 810);
  ist_model_fence_done_vmid(0, FI_HFENCE_GVMA, 0, 0, 0, 0, 1, 5, 820);
  expect_vcheck("pmp old after sfence and vmid gvma", 1, va, vsatp, hgatp, 850, 860, 0, 0, 0x300000ull, SZ_4K, 0);
  ist_model_fence_done_vmid(0, FI_HFENCE_GVMA, 0, 0, 0, 0, 0, 0, 900);
  expect_vcheck("pmp old after full gvma", 0, va, vsatp, hgatp, 950, 960, 0, 0, 0x300000ull, SZ_4K, 0);
  expect_vcheck("pmp denial after full gvma", 1, va, vsatp, hgatp, 950, 960, 1, 5, 0, 0, 0);
  (void)gleaf;
}

// Broadcast H forms with their VMID: a guest leaf change is bound by HFENCE.VVMA of its
// VMID and a G leaf change by HFENCE.GVMA, from the completion on, for early requests too
static void test_broadcast_vmid(void) {
  uint64_t groot;
  uint64_t vroot;
  uint64_t hgatp;
  uint64_t vsatp;
  uint64_t va = 0x2a5000ull;
  uint64_t vleaf;

  ist_model_clear();
  pmp_open(0, 0);
  groot = ist_pt_alloc_root(1, 0);
  hgatp = (8ull << 60) | (5ull << 44) | (groot >> 12);
  vroot = ist_guest_alloc(groot, 3, 0);
  vsatp = (8ull << 60) | (6ull << 44) | (vroot >> 12);
  vleaf = ist_vpt_map(vroot, 3, groot, 3, va, 0, pte_of(0x3000, LEAF_RWX), 0);
  ist_gpt_map(groot, 3, 0x3000000ull, 0, pte_of(0x100, G_LEAF), 0);
  ist_gpt_map(groot, 3, 0x4000000ull, 0, pte_of(0x200, G_LEAF), 0);

  ist_mem_write(vleaf, pte_of(0x4000, LEAF_RWX), 100);
  ist_model_broadcast_vmid(0, 1, va, 0, 0, 0, 0, 110, 120);
  ist_model_broadcast_vmid(1, 1, va, 0, 0, 1, 4, 130, 140);
  ist_model_broadcast_vmid(2, 0, 0, 0, 0, 1, 4, 150, 160);
  expect_vcheck("vs old after other commands", 1, va, vsatp, hgatp, 90, 200, 0, 0, 0x100000ull, SZ_4K, 0);
  ist_model_broadcast_vmid(1, 1, va, 1, 6, 1, 5, 210, 240);
  expect_vcheck("vs old before completion", 1, va, vsatp, hgatp, 90, 239, 0, 0, 0x100000ull, SZ_4K, 0);
  expect_vcheck("vs old after vvma", 0, va, vsatp, hgatp, 90, 240, 0, 0, 0x100000ull, SZ_4K, 0);
  expect_vcheck("vs new after vvma", 1, va, vsatp, hgatp, 90, 240, 0, 0, 0x200000ull, SZ_4K, 0);

  ist_mem_write(ist_gpt_slot(groot, 3, 0x4000000ull, 0, 0), pte_of(0x300, G_LEAF), 300);
  ist_model_broadcast_vmid(1, 0, 0, 0, 0, 1, 5, 310, 320);
  ist_model_broadcast_vmid(2, 1, 0x4000000ull, 0, 0, 1, 6, 330, 340);
  expect_vcheck("g old after other commands", 1, va, vsatp, hgatp, 290, 400, 0, 0, 0x200000ull, SZ_4K, 0);
  ist_model_broadcast_vmid(2, 1, 0x4000000ull, 0, 0, 1, 5, 410, 430);
  expect_vcheck("g old after gvma", 0, va, vsatp, hgatp, 290, 440, 0, 0, 0x200000ull, SZ_4K, 0);
  expect_vcheck("g new after gvma", 1, va, vsatp, hgatp, 290, 440, 0, 0, 0x300000ull, SZ_4K, 0);

  // VS leaf change and FORM 2: only a VMID-wide command without address removes the VS leaf
  ist_mem_write(vleaf, pte_of(0x3000, LEAF_RWX), 500);
  ist_model_broadcast_vmid(2, 1, 0x3000000ull, 0, 0, 1, 5, 510, 520);
  ist_model_broadcast_vmid(2, 0, 0, 0, 0, 1, 4, 530, 540);
  expect_vcheck("vs old after gvma of the new gpa", 1, va, vsatp, hgatp, 490, 600, 0, 0, 0x300000ull, SZ_4K, 0);
  ist_model_broadcast_vmid(2, 0, 0, 0, 0, 1, 5, 610, 620);
  expect_vcheck("vs old before gvma completion", 1, va, vsatp, hgatp, 490, 619, 0, 0, 0x300000ull, SZ_4K, 0);
  expect_vcheck("vs old after vmid gvma", 0, va, vsatp, hgatp, 490, 620, 0, 0, 0x300000ull, SZ_4K, 0);
  expect_vcheck("vs new after vmid gvma", 1, va, vsatp, hgatp, 490, 620, 0, 0, 0x100000ull, SZ_4K, 0);
  ist_mem_write(vleaf, pte_of(0x4000, LEAF_RWX), 700);
  ist_model_broadcast_vmid(2, 0, 0, 0, 0, 0, 0, 710, 720);
  expect_vcheck("vs old after gvma of every vmid", 0, va, vsatp, hgatp, 690, 730, 0, 0, 0x100000ull, SZ_4K, 0);
  expect_vcheck("vs new after gvma of every vmid", 1, va, vsatp, hgatp, 690, 730, 0, 0, 0x300000ull, SZ_4K, 0);
}

// FORM 2 with ADDR covers the G-stage translations of its guest physical page only: the
// G leaf of a VS table page, the G leaf of the final GPA, and a G superpage holding either
static void test_broadcast_gvma_pages(void) {
  uint64_t groot;
  uint64_t vroot;
  uint64_t hgatp;
  uint64_t vsatp;
  uint64_t va = 0x2a5000ull;
  uint64_t va2 = 0x2a6000ull;
  uint64_t table_gpa;
  uint64_t old_table;
  uint64_t new_table;
  uint64_t index;
  int i;

  ist_model_clear();
  pmp_open(0, 0);
  groot = ist_pt_alloc_root(1, 0);
  hgatp = (8ull << 60) | (5ull << 44) | (groot >> 12);
  vroot = ist_guest_alloc(groot, 3, 0);
  vsatp = (8ull << 60) | (6ull << 44) | (vroot >> 12);
  ist_vpt_map(vroot, 3, groot, 3, va, 0, pte_of(0x3000, LEAF_RWX), 0);
  ist_gpt_map(groot, 3, 0x3000000ull, 0, pte_of(0x100, G_LEAF), 0);
  ist_gpt_map(groot, 3, 0x4000000ull, 0, pte_of(0x200, G_LEAF), 0);
  ist_vpt_map(vroot, 3, groot, 3, va2, 0, pte_of(0x6001, LEAF_RWX), 0);
  ist_gpt_map(groot, 3, 0x6000000ull, 1, pte_of(0x800, G_LEAF), 0);

  // The VS leaf table page moves to a copy whose leaf points at GPA 0x4000000
  table_gpa = ist_vpt_table_gpa(vroot, 3, groot, 3, va, 0);
  old_table = ist_gpa_to_hpa(groot, 3, table_gpa);
  new_table = ist_pt_alloc(0);
  index = (va >> 12) & 0x1ff;
  for (i = 0; i < 512; i++) {
    uint64_t word = ist_mem_peek(old_table + 8ull * i);
    if ((uint64_t)i == index) word = pte_of(0x4000, LEAF_RWX);
    if (word) ist_mem_write(new_table + 8ull * i, word, 100);
  }
  ist_gpt_map(groot, 3, table_gpa, 0, pte_of(new_table >> 12, G_LEAF), 100);

  // Other pages of the VMID, another VMID, and the final GPA leave the table page alone
  ist_model_broadcast_vmid(2, 1, 0x5000000ull, 0, 0, 1, 5, 110, 120);
  ist_model_broadcast_vmid(2, 1, table_gpa, 0, 0, 1, 6, 130, 140);
  ist_model_broadcast_vmid(2, 1, 0x3000000ull, 0, 0, 1, 5, 150, 160);
  expect_vcheck("table page old after other pages", 1, va, vsatp, hgatp, 90, 200, 0, 0, 0x100000ull, SZ_4K, 0);
  expect_vcheck("table page new before its command", 1, va, vsatp, hgatp, 90, 200, 0, 0, 0x200000ull, SZ_4K, 0);

  // A command for any address of the table page requires the new table
  ist_model_broadcast_vmid(2, 1, table_gpa + 0x7f8, 0, 0, 1, 5, 210, 240);
  expect_vcheck("table page old before completion", 1, va, vsatp, hgatp, 90, 239, 0, 0, 0x100000ull, SZ_4K, 0);
  expect_vcheck("table page old after its command", 0, va, vsatp, hgatp, 90, 240, 0, 0, 0x100000ull, SZ_4K, 0);
  expect_vcheck("table page new after its command", 1, va, vsatp, hgatp, 90, 240, 0, 0, 0x200000ull, SZ_4K, 0);
  expect_vcheck("table page old for a later request", 0, va, vsatp, hgatp, 250, 260, 0, 0, 0x100000ull, SZ_4K, 0);

  // A final GPA in a 2 MiB G leaf: another 4 KiB page of it covers, the next 2 MiB does not
  ist_mem_write(ist_gpt_slot(groot, 3, 0x6000000ull, 1, 300), pte_of(0xa00, G_LEAF), 300);
  ist_model_broadcast_vmid(2, 1, 0x6200000ull, 0, 0, 1, 5, 310, 320);
  expect_vcheck("g superpage old after the next 2 MiB", 1, va2, vsatp, hgatp, 290, 330, 0, 0, 0x801000ull, SZ_4K, 0);
  ist_model_broadcast_vmid(2, 1, 0x61ff000ull, 0, 0, 0, 0, 410, 420);
  expect_vcheck("g superpage old after another page of it", 0, va2, vsatp, hgatp, 290, 430, 0, 0, 0x801000ull, SZ_4K,
                0);
  expect_vcheck("g superpage new after another page of it", 1, va2, vsatp, hgatp, 290, 430, 0, 0, 0xa01000ull, SZ_4K,
                0);

  // A G-stage address command never covers the VS leaf, which holds a GPA
  ist_vpt_map(vroot, 3, groot, 3, va, 0, pte_of(0x3000, LEAF_RWX), 500);
  ist_model_broadcast_vmid(2, 1, 0x4000000ull, 0, 0, 1, 5, 510, 520);
  ist_model_broadcast_vmid(2, 1, 0x3000000ull, 0, 0, 1, 5, 530, 540);
  expect_vcheck("vs leaf old after both GPAs", 1, va, vsatp, hgatp, 490, 600, 0, 0, 0x200000ull, SZ_4K, 0);
  expect_vcheck("vs leaf new after both GPAs", 1, va, vsatp, hgatp, 490, 600, 0, 0, 0x100000ull, SZ_4K, 0);
}

// Svadu access faults: a PTE outside the memory with atomics, and an AtomicCompare error
static void test_svadu_access_faults(void) {
  uint64_t root;
  uint64_t satp;
  uint64_t groot;
  uint64_t vroot;
  uint64_t hgatp;
  uint64_t vsatp;
  uint64_t slot;
  uint64_t gleaf;
  uint64_t va = 0x40201000ull;
  int status = LOAD_OK_STATUS | ST_M_ADUE;
  int gstatus = GSTATUS | ST_M_ADUE | ST_H_ADUE;

  ist_model_clear();
  ist_model_pmp_write(0, 0, 0x18 | 3, (1ull << 54) - 1, 0);
  ist_model_set_svadu(1);

  // Tables in memory without atomics: reads work, updates fault
  ist_pt_set_pool(0x8000000000ull, 0x8000100000ull);
  root = ist_pt_alloc(0);
  satp = SV39 | (3ull << 44) | (root >> 12);
  slot = ist_pt_map(root, 3, va, 0, pte_of(0x123, PTE_V | PTE_R | PTE_W | PTE_A), 0);
  expect_pa("no-atomic region load, A set", 0, va, ACC_LOAD, PRIV_S, satp, status, 0x123000ull, SZ_4K, 0);
  expect_fault("no-atomic region store, D clear", 0, va, ACC_STORE, PRIV_S, satp, status, 7);
  ist_mem_write(slot, pte_of(0x123, PTE_V | PTE_R | PTE_X), 10);
  expect_fault("no-atomic region fetch, A clear", 0, va, ACC_FETCH, PRIV_S, satp, status, 1);
  expect_fault("no-atomic region, Svade", 0, va, ACC_FETCH, PRIV_S, satp, LOAD_OK_STATUS, 12);

  // An error on the AtomicCompare of a leaf
  ist_pt_set_pool(0x10000000ull, 0x20000000ull);
  root = ist_pt_alloc(0);
  satp = SV39 | (3ull << 44) | (root >> 12);
  slot = ist_pt_map(root, 3, va, 0, pte_of(0x456, PTE_V | PTE_R | PTE_W), 20);
  expect_pa("atomic leaf load", 0, va, ACC_LOAD, PRIV_S, satp, status, 0x456000ull, SZ_4K, 0);
  ist_mem_set_atomic_err(slot, RESP_SLVERR);
  expect_fault("atomic slverr load", 0, va, ACC_LOAD, PRIV_S, satp, status, 5);
  expect_fault("atomic slverr store", 0, va, ACC_STORE, PRIV_S, satp, status, 7);
  ist_mem_write(slot, pte_of(0x456, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D), 30);
  expect_pa("atomic slverr, no update needed", 0, va, ACC_STORE, PRIV_S, satp, status, 0x456000ull, SZ_4K, 0);

  // An error on the G leaf of a VS table page gives the original access type's fault
  groot = ist_pt_alloc_root(1, 40);
  hgatp = SV39 | (9ull << 44) | (groot >> 12);
  vroot = ist_guest_alloc(groot, 3, 40);
  vsatp = SV39 | (4ull << 44) | (vroot >> 12);
  ist_vpt_map(vroot, 3, groot, 3, va, 0, pte_of(0x9000, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D), 40);
  ist_gpt_map(groot, 3, 0x9000000ull, 0, pte_of(0xabc, G_LEAF), 40);
  gleaf = ist_gpt_slot(groot, 3, vroot, 0, 40);
  ist_mem_write(gleaf, ist_mem_peek(gleaf) & ~PTE_A, 50);
  expect_v("g table leaf A", va, ACC_FETCH, PRIV_S, vsatp, hgatp, gstatus, 0xabc000ull, SZ_4K, 0);
  ist_mem_set_atomic_err(gleaf, RESP_DECERR);
  expect_vfault("g table leaf decerr", va, ACC_FETCH, PRIV_S, vsatp, hgatp, gstatus, 1, 0, 0, 0);
  ist_model_set_svadu(0);
}

int main(void) {
  test_sizes();
  test_faults();
  test_ordering();
  test_broadcast();
  test_iommu();
  test_napot_sibling();
  test_two_stage_sizes();
  test_guest_faults();
  test_svadu_order();
  test_two_stage_fences();
  test_broadcast_vmid();
  test_broadcast_gvma_pages();
  test_svadu_access_faults();
  printf("%d checks, %d failed\n", checks, failures);
  return failures ? 1 : 0;
}
