// Isiolo-TLB reference model: sparse memory, PMP, fence log and the walk
//
// A response is checked against every walk that the ordering rules allow. Each PTE
// read may return any version of its word that was current at some time between the
// last fence covering that PTE and the response, and each PMP check may use any PMP
// state between the last full fence and the response. The walk is enumerated over
// those choices and the response must equal one of the outcomes.
#include "ist_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define PA_MASK ((1ull << 56) - 1)
#define MAX_RESULTS 64

// Memory image

typedef struct {
  uint64_t time;
  uint64_t data;
  int resp;
} version_t;

typedef struct word {
  uint64_t addr;
  version_t *versions;
  int count;
  int capacity;
  struct word *next;
} word_t;

#define MEM_BUCKETS (1u << 20)
static word_t **mem_table;

static unsigned mem_hash(uint64_t addr) {
  uint64_t h = (addr >> 3) * 0x9e3779b97f4a7c15ull;
  return (unsigned)(h >> 44) & (MEM_BUCKETS - 1);
}

static word_t *mem_find(uint64_t addr, int create) {
  unsigned b;
  word_t *w;
  if (!mem_table) mem_table = (word_t **)calloc(MEM_BUCKETS, sizeof(word_t *));
  addr &= ~7ull;
  b = mem_hash(addr);
  for (w = mem_table[b]; w; w = w->next)
    if (w->addr == addr) return w;
  if (!create) return NULL;
  w = (word_t *)calloc(1, sizeof(word_t));
  w->addr = addr;
  w->next = mem_table[b];
  mem_table[b] = w;
  return w;
}

static void word_append(word_t *w, uint64_t time, uint64_t data, int resp) {
  version_t *last = w->count ? &w->versions[w->count - 1] : NULL;
  if (last && time < last->time) {
    fprintf(stderr, "ist_model: memory write at %llu before an earlier write at %llu\n", (unsigned long long)time,
            (unsigned long long)last->time);
    time = last->time;
  }
  if (last && last->time == time) {
    last->data = data;
    last->resp = resp;
    return;
  }
  if (w->count == w->capacity) {
    w->capacity = w->capacity ? 2 * w->capacity : 4;
    w->versions = (version_t *)realloc(w->versions, (size_t)w->capacity * sizeof(version_t));
  }
  w->versions[w->count].time = time;
  w->versions[w->count].data = data;
  w->versions[w->count].resp = resp;
  w->count++;
}

void ist_mem_write(uint64_t addr, uint64_t data, uint64_t time) {
  word_t *w = mem_find(addr, 1);
  int resp = w->count ? w->versions[w->count - 1].resp : RESP_OKAY;
  word_append(w, time, data, resp);
}

void ist_mem_set_err(uint64_t addr, int resp, uint64_t time) {
  word_t *w = mem_find(addr, 1);
  uint64_t data = w->count ? w->versions[w->count - 1].data : 0;
  word_append(w, time, data, resp);
}

int ist_mem_read(uint64_t addr, uint64_t *data) {
  word_t *w = mem_find(addr, 0);
  if (!w || !w->count) {
    *data = 0;
    return RESP_OKAY;
  }
  *data = w->versions[w->count - 1].data;
  return w->versions[w->count - 1].resp;
}

uint64_t ist_mem_peek(uint64_t addr) {
  uint64_t data;
  ist_mem_read(addr, &data);
  return data;
}

// PMP history

typedef struct {
  uint8_t cfg[IST_PMP_ENTRIES];
  uint64_t addr[IST_PMP_ENTRIES];
} pmp_state_t;

typedef struct {
  uint64_t time;
  pmp_state_t state;
} pmp_version_t;

typedef struct {
  pmp_version_t *versions;
  int count;
  int capacity;
} pmp_history_t;

static pmp_history_t pmp_hist[IST_MAX_CORES];

void ist_model_pmp_write(int core, int index, int cfg, uint64_t addr, uint64_t time) {
  pmp_history_t *h = &pmp_hist[core];
  pmp_state_t state;
  uint64_t effective = time + 2;
  if (h->count)
    state = h->versions[h->count - 1].state;
  else
    memset(&state, 0, sizeof(state));
  state.cfg[index & (IST_PMP_ENTRIES - 1)] = (uint8_t)cfg;
  state.addr[index & (IST_PMP_ENTRIES - 1)] = addr & ((1ull << 54) - 1);
  if (h->count && h->versions[h->count - 1].time >= effective) {
    h->versions[h->count - 1].state = state;
    return;
  }
  if (h->count == h->capacity) {
    h->capacity = h->capacity ? 2 * h->capacity : 8;
    h->versions = (pmp_version_t *)realloc(h->versions, (size_t)h->capacity * sizeof(pmp_version_t));
  }
  h->versions[h->count].time = effective;
  h->versions[h->count].state = state;
  h->count++;
}

// An S-mode 8-byte read: the lowest matching entry decides and must hold all 8 bytes
static int pmp_allows(const pmp_state_t *s, uint64_t addr) {
  int i;
  for (i = 0; i < IST_PMP_ENTRIES; i++) {
    int mode = (s->cfg[i] >> 3) & 3;
    uint64_t lo;
    uint64_t hi;
    if (mode == 0) continue;
    if (mode == 1) {
      lo = i ? s->addr[i - 1] << 2 : 0;
      hi = s->addr[i] << 2;
      if (lo >= hi) continue;
    } else if (mode == 2) {
      lo = s->addr[i] << 2;
      hi = lo + 4;
    } else {
      int ones = 0;
      while (ones < 54 && ((s->addr[i] >> ones) & 1)) ones++;
      if (ones >= 54) {
        lo = 0;
        hi = 1ull << 56;
      } else {
        lo = (s->addr[i] >> (ones + 1)) << (ones + 1) << 2;
        hi = lo + (1ull << (ones + 3));
      }
    }
    if (addr < hi && addr + 8 > lo) return addr >= lo && addr + 8 <= hi && (s->cfg[i] & 1);
  }
  return 0;
}

static int pma_memory(uint64_t addr) { return addr < 0xC000000000ull; }

// Fence log

typedef struct {
  uint64_t time;
  int has_addr;
  uint64_t vpn;
  int has_asid;
  uint32_t asid;
} fence_t;

typedef struct {
  fence_t *fences;
  int count;
  int capacity;
} fence_list_t;

static fence_list_t core_fences[IST_MAX_CORES];
static fence_list_t all_fences;
static fence_list_t pending_inval[IST_MAX_CORES];

// Broadcast commands: time is the completion, issued the BCAST_CMD write
static fence_list_t bcast_fences;
static uint64_t *bcast_issued;
static int bcast_issued_capacity;

static void fence_push(fence_list_t *l, int has_addr, uint64_t addr, int has_asid, int asid, uint64_t time) {
  if (l->count == l->capacity) {
    l->capacity = l->capacity ? 2 * l->capacity : 16;
    l->fences = (fence_t *)realloc(l->fences, (size_t)l->capacity * sizeof(fence_t));
  }
  l->fences[l->count].time = time;
  l->fences[l->count].has_addr = has_addr;
  l->fences[l->count].vpn = addr >> 12;
  l->fences[l->count].has_asid = has_asid;
  l->fences[l->count].asid = (uint32_t)asid & 0xffff;
  l->count++;
}

static void flush_pending(int core, uint64_t time) {
  fence_list_t *p = &pending_inval[core];
  int i;
  for (i = 0; i < p->count; i++)
    fence_push(&core_fences[core], p->fences[i].has_addr, p->fences[i].vpn << 12, p->fences[i].has_asid,
               (int)p->fences[i].asid, time);
  p->count = 0;
}

void ist_model_fence_done(int core, int insn, int has_addr, uint64_t addr, int has_asid, int asid, uint64_t time) {
  switch (insn) {
    case FI_SFENCE_VMA:
      flush_pending(core, time);
      fence_push(&core_fences[core], has_addr, addr, has_asid, asid, time);
      break;
    case FI_SINVAL_VMA:
      // Carried out at some point before the next SFENCE.INVAL.IR completes
      fence_push(&pending_inval[core], has_addr, addr, has_asid, asid, time);
      break;
    case FI_SFENCE_INVAL_IR:
      flush_pending(core, time);
      break;
    default:
      // The H forms cover no V=0 translation, and SFENCE.W.INVAL only orders stores
      break;
  }
}

void ist_model_broadcast_done(int has_addr, uint64_t addr, int has_asid, int asid, uint64_t time) {
  fence_push(&all_fences, has_addr, addr, has_asid, asid, time);
}

void ist_model_broadcast(int form, int has_addr, uint64_t addr, int has_asid, int asid, uint64_t issued,
                         uint64_t completed) {
  // The H forms cover no V=0 translation
  if (form != 0) return;
  if (bcast_fences.count == bcast_issued_capacity) {
    bcast_issued_capacity = bcast_issued_capacity ? 2 * bcast_issued_capacity : 16;
    bcast_issued = (uint64_t *)realloc(bcast_issued, (size_t)bcast_issued_capacity * sizeof(uint64_t));
  }
  bcast_issued[bcast_fences.count] = issued;
  fence_push(&bcast_fences, has_addr, addr, has_asid, asid, completed);
}

void ist_model_block_reset(uint64_t time) {
  int c;
  fence_push(&all_fences, 0, 0, 0, 0, time);
  for (c = 0; c < IST_MAX_CORES; c++) pending_inval[c].count = 0;
}

// What a cached item needs for a fence to cover it
typedef struct {
  int leaf;        // a leaf (or a fault), else a non-leaf pointer
  uint64_t vpn;    // request page number
  uint64_t mask;   // page-number bits that the leaf's page keeps
  int global;      // G along the path
  uint32_t asid;
  int full_only;   // only fences with neither address nor ASID (PMP state)
} cover_t;

static int fence_covers(const fence_t *f, const cover_t *c) {
  if (c->full_only) return !f->has_addr && !f->has_asid;
  if (f->has_addr) {
    if (!c->leaf) return 0;
    if (((f->vpn ^ c->vpn) & c->mask) != 0) return 0;
  }
  if (f->has_asid && (c->global || f->asid != c->asid)) return 0;
  return 1;
}

static uint64_t list_last_cover(const fence_list_t *l, uint64_t accept, const cover_t *c) {
  int i;
  for (i = l->count - 1; i >= 0; i--) {
    if (l->fences[i].time >= accept) continue;
    if (fence_covers(&l->fences[i], c)) return l->fences[i].time;
  }
  return 0;
}

// A response given once a covering broadcast has completed must come from PTE reads
// made after its BCAST_CMD write, whenever its request was accepted
static uint64_t bcast_last_cover(uint64_t resp, const cover_t *c) {
  int i;
  for (i = bcast_fences.count - 1; i >= 0; i--) {
    if (bcast_fences.fences[i].time > resp) continue;
    if (fence_covers(&bcast_fences.fences[i], c)) return bcast_issued[i];
  }
  return 0;
}

static uint64_t last_cover(int core, uint64_t accept, uint64_t resp, const cover_t *c) {
  uint64_t a = list_last_cover(&core_fences[core], accept, c);
  uint64_t b = list_last_cover(&all_fences, accept, c);
  uint64_t d = bcast_last_cover(resp, c);
  if (b > a) a = b;
  return d > a ? d : a;
}

// Walk enumeration

typedef struct {
  int core;
  uint64_t va;
  int access;
  int priv;
  uint64_t satp;
  int status;
  uint64_t accept;
  uint64_t resp;
  int exact;         // one walk at time resp, latest versions only
  uint32_t asid;
  uint64_t lo_full;  // last full fence before acceptance
  ist_result_t results[MAX_RESULTS];
  int count;
} walk_t;

static void add_result(walk_t *w, int fault, int cause, uint64_t pa, int size, int pbmt) {
  int i;
  ist_result_t r;
  memset(&r, 0, sizeof(r));
  r.fault = fault;
  r.cause = cause;
  if (!fault) {
    r.pa = pa & PA_MASK;
    r.size = size;
    r.pbmt = pbmt;
  }
  for (i = 0; i < w->count; i++)
    if (!memcmp(&w->results[i], &r, sizeof(r))) return;
  if (w->count < MAX_RESULTS) w->results[w->count++] = r;
}

static int page_cause(int access) {
  if (access == ACC_FETCH) return 12;
  if (access == ACC_STORE || access == ACC_AMO) return 15;
  return 13;
}

static int access_cause(int access) {
  if (access == ACC_FETCH) return 1;
  if (access == ACC_STORE || access == ACC_AMO) return 7;
  return 5;
}

static uint64_t size_mask(int size) {
  switch (size) {
    case SZ_2M:
      return ~0x1ffull;
    case SZ_1G:
      return ~0x3ffffull;
    case SZ_512G:
      return ~0x7ffffffull;
    default:
      return ~0ull;  // 4 KiB, and NAPOT, which software fences per 4 KiB region
  }
}

// Does an item valid over [start, end) overlap the window [lo, resp]
static int overlaps(uint64_t start, uint64_t end, uint64_t lo, uint64_t resp) { return end > lo && start <= resp; }

static uint64_t leaf_lo(walk_t *w, int size, int global) {
  cover_t c;
  c.leaf = 1;
  c.vpn = w->va >> 12;
  c.mask = size_mask(size);
  c.global = global;
  c.asid = w->asid;
  c.full_only = 0;
  return last_cover(w->core, w->accept, w->resp, &c);
}

static uint64_t nonleaf_lo(walk_t *w, int global) {
  cover_t c;
  c.leaf = 0;
  c.vpn = w->va >> 12;
  c.mask = ~0ull;
  c.global = global;
  c.asid = w->asid;
  c.full_only = 0;
  return last_cover(w->core, w->accept, w->resp, &c);
}

// Possible PMP verdicts of one read: bit 0 allowed, bit 1 denied
static int pmp_verdicts(walk_t *w, uint64_t addr) {
  pmp_history_t *h = &pmp_hist[w->core];
  pmp_state_t none;
  int verdicts = 0;
  int i;
  memset(&none, 0, sizeof(none));
  for (i = -1; i < h->count; i++) {
    uint64_t start = i < 0 ? 0 : h->versions[i].time;
    uint64_t end = i + 1 < h->count ? h->versions[i + 1].time : ~0ull;
    const pmp_state_t *s = i < 0 ? &none : &h->versions[i].state;
    int hit = w->exact ? (start <= w->resp && end > w->resp) : overlaps(start, end, w->lo_full, w->resp);
    if (start == end || !hit) continue;
    verdicts |= pmp_allows(s, addr) ? 1 : 2;
  }
  return verdicts;
}

static void walk_level(walk_t *w, int level, uint64_t table, int global);

// One version of the PTE at this level, valid over [start, end)
static void walk_pte(walk_t *w, int level, uint64_t pte, int resp, uint64_t start, uint64_t end, int global) {
  int access = w->access;
  int store = access == ACC_STORE || access == ACC_AMO;
  int pbmt = (int)((pte >> PTE_PBMT_SHIFT) & 3);
  uint64_t ppn = (pte >> PTE_PPN_SHIFT) & ((1ull << 44) - 1);
  int pbmte = (w->status & ST_M_PBMTE) != 0;
  int leaf_global = global || (pte & PTE_G);
  int ok;
  int size;

  // Faults that no cached entry can hold are checked against the 4 KiB window
  if (resp != RESP_OKAY) {
    if (overlaps(start, end, leaf_lo(w, SZ_4K, global), w->resp)) add_result(w, 1, access_cause(access), 0, 0, 0);
    return;
  }
  if (!(pte & PTE_V) || (!(pte & PTE_R) && (pte & PTE_W)) || ((pte >> 54) & 0x7f) || pbmt == 3 ||
      (pbmt && !pbmte)) {
    if (overlaps(start, end, leaf_lo(w, SZ_4K, global), w->resp)) add_result(w, 1, page_cause(access), 0, 0, 0);
    return;
  }

  // Pointer to the next level
  if (!(pte & (PTE_R | PTE_X))) {
    if (level == 0 || (pte & (PTE_D | PTE_A | PTE_U | PTE_N)) || pbmt) {
      if (overlaps(start, end, leaf_lo(w, SZ_4K, global), w->resp)) add_result(w, 1, page_cause(access), 0, 0, 0);
      return;
    }
    if (overlaps(start, end, nonleaf_lo(w, leaf_global), w->resp)) walk_level(w, level - 1, ppn << 12, leaf_global);
    return;
  }

  // Leaf encoding
  if (pte & PTE_N) {
    if (level != 0 || (ppn & 0xf) != 0x8) {
      if (overlaps(start, end, leaf_lo(w, SZ_4K, global), w->resp)) add_result(w, 1, page_cause(access), 0, 0, 0);
      return;
    }
  }
  if (level > 0 && (ppn & ((1ull << (9 * level)) - 1))) {
    if (overlaps(start, end, leaf_lo(w, SZ_4K, global), w->resp)) add_result(w, 1, page_cause(access), 0, 0, 0);
    return;
  }
  size = level == 0 ? ((pte & PTE_N) ? SZ_64K : SZ_4K) : level == 1 ? SZ_2M : level == 2 ? SZ_1G : SZ_512G;
  if (!overlaps(start, end, leaf_lo(w, size, leaf_global), w->resp)) return;

  // Privilege, then R, W and X, then Svade
  if (w->priv == PRIV_U)
    ok = (pte & PTE_U) != 0;
  else if (access == ACC_FETCH)
    ok = !(pte & PTE_U);
  else
    ok = !(pte & PTE_U) || (w->status & ST_SUM);
  if (ok) {
    switch (access) {
      case ACC_FETCH:
      case ACC_HLVX:
        ok = (pte & PTE_X) != 0;
        break;
      case ACC_LOAD:
        ok = (pte & PTE_R) || ((pte & PTE_X) && (w->status & ST_MXR));
        break;
      default:
        ok = (pte & PTE_W) != 0;
        break;
    }
  }
  if (!ok || !(pte & PTE_A) || (store && !(pte & PTE_D))) {
    add_result(w, 1, page_cause(access), 0, 0, 0);
    return;
  }

  if (size == SZ_64K) {
    add_result(w, 0, 0, ((ppn & ~0xfull) << 12) | (w->va & 0xffff), size, pbmt);
  } else {
    uint64_t low = (1ull << (12 + 9 * level)) - 1;
    add_result(w, 0, 0, ((ppn << 12) & ~low) | (w->va & low), size, pbmt);
  }
}

// An L1 keeps the whole 64 KiB of a NAPOT leaf that a walk of another 4 KiB region
// of the range found, so any NAPOT leaf among the sixteen PTEs of the range may
// answer a request without its own PTE being read
static void walk_napot_siblings(walk_t *w, uint64_t table, int global) {
  uint64_t own = (w->va >> 12) & 0x1ff;
  uint64_t j;
  int i;
  for (j = own & ~0xfull; j < (own & ~0xfull) + 16; j++) {
    uint64_t addr = (table + j * 8) & PA_MASK;
    word_t *word;
    if (j == own || !pma_memory(addr) || !(pmp_verdicts(w, addr) & 1)) continue;
    word = mem_find(addr, 0);
    if (!word) continue;
    for (i = 0; i < word->count; i++) {
      uint64_t pte = word->versions[i].data;
      uint64_t start = word->versions[i].time;
      uint64_t end = i + 1 < word->count ? word->versions[i + 1].time : ~0ull;
      if (word->versions[i].resp != RESP_OKAY || !overlaps(start, end, w->lo_full, w->resp)) continue;
      if (!(pte & PTE_V) || !(pte & PTE_N) || !(pte & (PTE_R | PTE_X)) || ((pte >> PTE_PPN_SHIFT) & 0xf) != 0x8)
        continue;
      walk_pte(w, 0, pte, RESP_OKAY, start, end, global);
    }
  }
}

static void walk_level(walk_t *w, int level, uint64_t table, int global) {
  uint64_t vpn_i = (w->va >> (12 + 9 * level)) & 0x1ff;
  uint64_t addr = (table + vpn_i * 8) & PA_MASK;
  int verdicts;
  word_t *word;
  int i;

  if (level == 0 && !w->exact) walk_napot_siblings(w, table, global);
  if (!pma_memory(addr)) {
    add_result(w, 1, access_cause(w->access), 0, 0, 0);
    return;
  }
  verdicts = pmp_verdicts(w, addr);
  if (verdicts & 2) add_result(w, 1, access_cause(w->access), 0, 0, 0);
  if (!(verdicts & 1)) return;

  word = mem_find(addr, 0);
  if (!word || !word->count) {
    walk_pte(w, level, 0, RESP_OKAY, 0, ~0ull, global);
    return;
  }
  if (w->exact) {
    for (i = word->count - 1; i >= 0; i--)
      if (word->versions[i].time <= w->resp) break;
    if (i < 0)
      walk_pte(w, level, 0, RESP_OKAY, 0, ~0ull, global);
    else
      walk_pte(w, level, word->versions[i].data, word->versions[i].resp, 0, ~0ull, global);
    return;
  }
  if (word->versions[0].time > 0 && overlaps(0, word->versions[0].time, w->lo_full, w->resp))
    walk_pte(w, level, 0, RESP_OKAY, 0, word->versions[0].time, global);
  for (i = 0; i < word->count; i++) {
    uint64_t start = word->versions[i].time;
    uint64_t end = i + 1 < word->count ? word->versions[i + 1].time : ~0ull;
    if (!overlaps(start, end, w->lo_full, w->resp)) continue;
    walk_pte(w, level, word->versions[i].data, word->versions[i].resp, start, end, global);
  }
}

static void walk_all(walk_t *w) {
  int mode = (int)(w->satp >> 60);
  int levels;
  int vbits;
  uint64_t top;
  cover_t full;

  w->count = 0;
  if (w->priv == PRIV_M || (mode != 8 && mode != 9)) {
    if (w->va >> 56)
      add_result(w, 1, access_cause(w->access), 0, 0, 0);
    else
      add_result(w, 0, 0, w->va, SZ_4K, 0);
    return;
  }
  levels = mode == 8 ? 3 : 4;
  vbits = 12 + 9 * levels;
  top = w->va >> (vbits - 1);
  if (top != 0 && top != (~0ull >> (vbits - 1))) {
    add_result(w, 1, page_cause(w->access), 0, 0, 0);
    return;
  }
  w->asid = (uint32_t)(w->satp >> 44) & 0xffff;
  memset(&full, 0, sizeof(full));
  full.full_only = 1;
  w->lo_full = last_cover(w->core, w->accept, w->resp, &full);
  walk_level(w, levels - 1, (w->satp & ((1ull << 44) - 1)) << 12, 0);
}

static walk_t walk_state;
static char message[4096];

void ist_model_translate(int core, uint64_t va, int access, int priv, uint64_t satp, int status, uint64_t now,
                         ist_result_t *res) {
  walk_t *w = &walk_state;
  memset(w, 0, sizeof(*w));
  w->core = core;
  w->va = va;
  w->access = access;
  w->priv = priv;
  w->satp = satp;
  w->status = status;
  w->accept = now + 1;
  w->resp = now;
  w->exact = 1;
  walk_all(w);
  if (w->count != 1) fprintf(stderr, "ist_model: exact walk gave %d results\n", w->count);
  *res = w->results[0];
}

void ist_model_expect(int core, uint64_t va, int access, int priv, uint64_t satp, int status, uint64_t now,
                      int *fault, int *cause, uint64_t *pa, int *size, int *pbmt) {
  ist_result_t r;
  ist_model_translate(core, va, access, priv, satp, status, now, &r);
  *fault = r.fault;
  *cause = r.cause;
  *pa = r.pa;
  *size = r.size;
  *pbmt = r.pbmt;
}

static int append_result(char *p, size_t room, const ist_result_t *r) {
  if (r->fault) return snprintf(p, room, " {fault cause %d}", r->cause);
  return snprintf(p, room, " {pa %014llx size %d pbmt %d}", (unsigned long long)r->pa, r->size, r->pbmt);
}

int ist_model_check(int core, uint64_t va, int access, int priv, uint64_t satp, int status, uint64_t accept,
                    uint64_t resp, int fault, int cause, uint64_t pa, int size, int pbmt) {
  walk_t *w = &walk_state;
  ist_result_t seen;
  int i;
  size_t used;
  memset(w, 0, sizeof(*w));
  w->core = core;
  w->va = va;
  w->access = access;
  w->priv = priv;
  w->satp = satp;
  w->status = status;
  w->accept = accept;
  w->resp = resp;
  walk_all(w);
  for (i = 0; i < w->count; i++) {
    const ist_result_t *r = &w->results[i];
    if (fault != r->fault) continue;
    if (fault && cause == r->cause && pa == 0) return 0;
    if (!fault && pa == r->pa && size == r->size && pbmt == r->pbmt) return 0;
  }
  memset(&seen, 0, sizeof(seen));
  seen.fault = fault;
  seen.cause = cause;
  seen.pa = pa;
  seen.size = size;
  seen.pbmt = pbmt;
  used = (size_t)snprintf(message, sizeof(message), "core %d va %016llx access %d priv %d satp %016llx expected",
                          core, (unsigned long long)va, access, priv, (unsigned long long)satp);
  for (i = 0; i < w->count && used < sizeof(message) - 64; i++)
    used += (size_t)append_result(message + used, sizeof(message) - used, &w->results[i]);
  used += (size_t)snprintf(message + used, sizeof(message) - used, " seen");
  if (fault) {
    snprintf(message + used, sizeof(message) - used, " {fault cause %d pa %014llx}", cause, (unsigned long long)pa);
  } else {
    append_result(message + used, sizeof(message) - used, &seen);
  }
  return 1;
}

const char *ist_model_message(void) { return message; }

// Page-table construction

static uint64_t pool_next = 0x10000000ull;
static uint64_t pool_limit = 0x20000000ull;

void ist_pt_set_pool(uint64_t base, uint64_t limit) {
  pool_next = base;
  pool_limit = limit;
}

uint64_t ist_pt_alloc(uint64_t time) {
  uint64_t page = pool_next;
  (void)time;
  if (pool_next + 4096 > pool_limit) {
    fprintf(stderr, "ist_model: page-table pool exhausted\n");
    return pool_next;
  }
  pool_next += 4096;
  return page;
}

uint64_t ist_pt_slot(uint64_t root, int levels, uint64_t va, int level, uint64_t time) {
  uint64_t table = root;
  int l;
  for (l = levels - 1; l > level; l--) {
    uint64_t slot = table + ((va >> (12 + 9 * l)) & 0x1ff) * 8;
    uint64_t pte = ist_mem_peek(slot);
    if (!(pte & PTE_V) || (pte & (PTE_R | PTE_X))) {
      uint64_t next = ist_pt_alloc(time);
      pte = ((next >> 12) << PTE_PPN_SHIFT) | PTE_V;
      ist_mem_write(slot, pte, time);
    }
    table = ((pte >> PTE_PPN_SHIFT) & ((1ull << 44) - 1)) << 12;
  }
  return table + ((va >> (12 + 9 * level)) & 0x1ff) * 8;
}

uint64_t ist_pt_map(uint64_t root, int levels, uint64_t va, int leaf_level, uint64_t pte, uint64_t time) {
  uint64_t slot = ist_pt_slot(root, levels, va, leaf_level, time);
  ist_mem_write(slot, pte, time);
  return slot;
}

// Clear everything between tests

static void fence_list_free(fence_list_t *l) {
  free(l->fences);
  memset(l, 0, sizeof(*l));
}

void ist_model_clear(void) {
  unsigned b;
  int c;
  if (mem_table) {
    for (b = 0; b < MEM_BUCKETS; b++) {
      word_t *w = mem_table[b];
      while (w) {
        word_t *next = w->next;
        free(w->versions);
        free(w);
        w = next;
      }
      mem_table[b] = NULL;
    }
  }
  for (c = 0; c < IST_MAX_CORES; c++) {
    free(pmp_hist[c].versions);
    memset(&pmp_hist[c], 0, sizeof(pmp_hist[c]));
    fence_list_free(&core_fences[c]);
    fence_list_free(&pending_inval[c]);
  }
  fence_list_free(&all_fences);
  fence_list_free(&bcast_fences);
  free(bcast_issued);
  bcast_issued = NULL;
  bcast_issued_capacity = 0;
  pool_next = 0x10000000ull;
  pool_limit = 0x20000000ull;
}
