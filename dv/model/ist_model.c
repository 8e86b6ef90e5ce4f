// Isiolo-TLB reference model: sparse memory, PMP, fence log and the walk
//
// A response is checked against every walk that the ordering rules allow. Each PTE
// read may return any version of its word that was current at some time between the
// last fence covering that PTE and the response, and each PMP check may use any PMP
// state between the last full fence and the response. The walk is enumerated over
// those choices and the response must equal one of the outcomes. In a two-stage walk
// every VS-stage PTE is covered by HFENCE.VVMA of its guest VA and every G-stage PTE
// by HFENCE.GVMA of the GPA that it translates, each on its own.
#include "ist_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define PA_MASK ((1ull << 56) - 1)
#define MAX_RESULTS 256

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

// Did the word hold data at some time up to and including time
int ist_mem_held(uint64_t addr, uint64_t data, uint64_t time) {
  word_t *w = mem_find(addr, 0);
  int i;
  if (!w || !w->count) return data == 0;
  if (w->versions[0].time > 0 && data == 0) return 1;
  for (i = 0; i < w->count && w->versions[i].time <= time; i++)
    if (w->versions[i].data == data) return 1;
  return 0;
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

// An S-mode 8-byte access: the lowest matching entry decides and must hold all 8 bytes.
// perm is 1 for a read and 2 for a write.
static int pmp_allows(const pmp_state_t *s, uint64_t addr, int perm) {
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
    if (addr < hi && addr + 8 > lo) return addr >= lo && addr + 8 <= hi && (s->cfg[i] & perm);
  }
  return 0;
}

static int pma_memory(uint64_t addr) { return addr < 0xC000000000ull; }
static int pma_atomic(uint64_t addr) { return addr < 0x8000000000ull; }

// Error responses that the AXI model gives to an AtomicCompare, by PTE address

#define MAX_ATOMIC_ERRORS 64

typedef struct {
  uint64_t addr;
  int resp;
} atomic_err_t;

static atomic_err_t atomic_errors[MAX_ATOMIC_ERRORS];
static int atomic_error_count;

void ist_mem_set_atomic_err(uint64_t addr, int resp) {
  int i;
  addr &= ~7ull;
  for (i = 0; i < atomic_error_count; i++) {
    if (atomic_errors[i].addr == addr) {
      atomic_errors[i].resp = resp;
      return;
    }
  }
  if (atomic_error_count == MAX_ATOMIC_ERRORS) {
    fprintf(stderr, "ist_model: too many AtomicCompare error addresses\n");
    return;
  }
  atomic_errors[atomic_error_count].addr = addr;
  atomic_errors[atomic_error_count].resp = resp;
  atomic_error_count++;
}

int ist_mem_atomic_err(uint64_t addr) {
  int i;
  addr &= ~7ull;
  for (i = 0; i < atomic_error_count; i++)
    if (atomic_errors[i].addr == addr) return atomic_errors[i].resp;
  return RESP_OKAY;
}

// An A/D update of the PTE at addr ends in an access fault
static int update_denied(uint64_t addr) { return !pma_atomic(addr) || ist_mem_atomic_err(addr) != RESP_OKAY; }

// Fence log

enum { FK_VMA, FK_VVMA, FK_GVMA, FK_ALL };

typedef struct {
  uint64_t time;
  int kind;
  int has_addr;
  uint64_t vpn;  // VA page, or GPA page for FK_GVMA
  int has_asid;
  uint32_t asid;
  int has_vmid;
  uint32_t vmid;
  int broadcast;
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

static void fence_push(fence_list_t *l, const fence_t *f, uint64_t time) {
  if (l->count == l->capacity) {
    l->capacity = l->capacity ? 2 * l->capacity : 16;
    l->fences = (fence_t *)realloc(l->fences, (size_t)l->capacity * sizeof(fence_t));
  }
  l->fences[l->count] = *f;
  l->fences[l->count].time = time;
  l->count++;
}

static void flush_pending(int core, uint64_t time) {
  fence_list_t *p = &pending_inval[core];
  int i;
  for (i = 0; i < p->count; i++) fence_push(&core_fences[core], &p->fences[i], time);
  p->count = 0;
}

static int fence_kind(int insn) {
  switch (insn) {
    case FI_HFENCE_VVMA:
    case FI_HINVAL_VVMA:
      return FK_VVMA;
    case FI_HFENCE_GVMA:
    case FI_HINVAL_GVMA:
      return FK_GVMA;
    default:
      return FK_VMA;
  }
}

void ist_model_fence_done_vmid(int core, int insn, int has_addr, uint64_t addr, int has_asid, int asid, int has_vmid,
                               int vmid, uint64_t time) {
  fence_t f;
  memset(&f, 0, sizeof(f));
  f.kind = fence_kind(insn);
  f.has_addr = has_addr;
  f.vpn = addr >> 12;
  f.has_asid = has_asid && f.kind != FK_GVMA;
  f.asid = (uint32_t)asid & 0xffff;
  f.has_vmid = has_vmid && f.kind != FK_VMA;
  f.vmid = (uint32_t)vmid & 0x3fff;
  switch (insn) {
    case FI_SFENCE_VMA:
    case FI_HFENCE_VVMA:
    case FI_HFENCE_GVMA:
      // A blocking fence completes after every earlier queued invalidation
      flush_pending(core, time);
      fence_push(&core_fences[core], &f, time);
      break;
    case FI_SINVAL_VMA:
    case FI_HINVAL_VVMA:
    case FI_HINVAL_GVMA:
      // Carried out at some point before the next blocking fence or SFENCE.INVAL.IR completes
      fence_push(&pending_inval[core], &f, time);
      break;
    case FI_SFENCE_INVAL_IR:
      flush_pending(core, time);
      break;
    default:
      // SFENCE.W.INVAL only orders stores
      break;
  }
}

void ist_model_fence_done(int core, int insn, int has_addr, uint64_t addr, int has_asid, int asid, uint64_t time) {
  ist_model_fence_done_vmid(core, insn, has_addr, addr, has_asid, asid, 0, 0, time);
}

void ist_model_broadcast_done(int has_addr, uint64_t addr, int has_asid, int asid, uint64_t time) {
  fence_t f;
  memset(&f, 0, sizeof(f));
  f.kind = FK_VMA;
  f.has_addr = has_addr;
  f.vpn = addr >> 12;
  f.has_asid = has_asid;
  f.asid = (uint32_t)asid & 0xffff;
  fence_push(&all_fences, &f, time);
}

void ist_model_broadcast(int form, int has_addr, uint64_t addr, int has_asid, int asid, uint64_t issued,
                         uint64_t completed) {
  fence_t f;
  // The H forms are not modelled, so they are never required to cover anything
  if (form != 0) return;
  if (bcast_fences.count == bcast_issued_capacity) {
    bcast_issued_capacity = bcast_issued_capacity ? 2 * bcast_issued_capacity : 16;
    bcast_issued = (uint64_t *)realloc(bcast_issued, (size_t)bcast_issued_capacity * sizeof(uint64_t));
  }
  bcast_issued[bcast_fences.count] = issued;
  memset(&f, 0, sizeof(f));
  f.kind = FK_VMA;
  f.has_addr = has_addr;
  f.vpn = addr >> 12;
  f.has_asid = has_asid;
  f.asid = (uint32_t)asid & 0xffff;
  fence_push(&bcast_fences, &f, completed);
}

// The same with the VMID, so that the H forms cover what their instructions cover
void ist_model_broadcast_vmid(int form, int has_addr, uint64_t addr, int has_asid, int asid, int has_vmid, int vmid,
                              uint64_t issued, uint64_t completed) {
  fence_t f;
  if (bcast_fences.count == bcast_issued_capacity) {
    bcast_issued_capacity = bcast_issued_capacity ? 2 * bcast_issued_capacity : 16;
    bcast_issued = (uint64_t *)realloc(bcast_issued, (size_t)bcast_issued_capacity * sizeof(uint64_t));
  }
  bcast_issued[bcast_fences.count] = issued;
  memset(&f, 0, sizeof(f));
  f.kind = form == 2 ? FK_GVMA : form == 1 ? FK_VVMA : FK_VMA;
  f.has_addr = has_addr;
  f.vpn = addr >> 12;
  f.has_asid = has_asid && f.kind != FK_GVMA;
  f.asid = (uint32_t)asid & 0xffff;
  f.has_vmid = has_vmid && f.kind != FK_VMA;
  f.vmid = (uint32_t)vmid & 0x3fff;
  f.broadcast = 1;
  fence_push(&bcast_fences, &f, completed);
}

int ist_model_iommu_done(int form, int has_addr, uint64_t addr, int has_asid, int asid, int has_vmid, int vmid,
                         uint64_t accepted, uint64_t completed) {
  if (form < 0 || form > 2) return IOMMU_BAD_FORM;
  ist_model_broadcast_vmid(form, has_addr, addr, has_asid, asid, has_vmid, vmid, accepted, completed);
  return IOMMU_OK;
}

void ist_model_block_reset(uint64_t time) {
  fence_t f;
  int c;
  memset(&f, 0, sizeof(f));
  f.kind = FK_ALL;
  fence_push(&all_fences, &f, time);
  for (c = 0; c < IST_MAX_CORES; c++) pending_inval[c].count = 0;
}

// What a cached item needs for a fence to cover it

enum { IT_S, IT_VS, IT_G, IT_PMP };

typedef struct {
  int stage;      // IT_S first stage of V=0, IT_VS, IT_G, or IT_PMP for PMP state
  int leaf;       // a leaf (or a fault), else a non-leaf pointer
  uint64_t vpn;   // VA page, or GPA page for IT_G
  uint64_t mask;  // page-number bits that the leaf's page keeps
  int global;     // G along the path
  uint32_t asid;
  uint32_t vmid;
  int virt;       // IT_PMP: state cached for a V=1 translation
  int nested;     // IT_VS: the G stage is not Bare
} cover_t;

static int fence_covers(const fence_t *f, const cover_t *c) {
  if (f->kind == FK_ALL) return 1;
  switch (c->stage) {
    case IT_PMP:
      // HFENCE.GVMA x0, x0 resynchronizes PMP for both guest stages, SFENCE.VMA x0, x0 for V=0
      if (c->virt) return f->kind == FK_GVMA && !f->has_addr && !f->has_vmid;
      return f->kind == FK_VMA && !f->has_addr && !f->has_asid;
    case IT_S:
      if (f->kind != FK_VMA) return 0;
      break;
    case IT_VS:
      // A FORM 2 broadcast without an address also removes the VS leaf of every
      // two-stage translation of its VMID. VS table entries hold GPAs and stay.
      if (f->kind == FK_GVMA && f->broadcast && !f->has_addr && c->leaf && c->nested)
        return !f->has_vmid || f->vmid == c->vmid;
      if (f->kind != FK_VVMA || (f->has_vmid && f->vmid != c->vmid)) return 0;
      break;
    default:
      if (f->kind != FK_GVMA || (f->has_vmid && f->vmid != c->vmid)) return 0;
      if (f->has_addr) return c->leaf && ((f->vpn ^ c->vpn) & c->mask) == 0;
      return 1;
  }
  if (f->has_addr) {
    if (!c->leaf) return 0;
    if (((f->vpn ^ c->vpn) & c->mask) != 0) return 0;
  }
  if (f->has_asid && (c->global || f->asid != c->asid)) return 0;
  return 1;
}

// A core's own fence orders a request accepted in the cycle of its done pulse, because the
// request channel opens in that cycle
static uint64_t list_last_cover(const fence_list_t *l, uint64_t accept, const cover_t *c, int own) {
  int i;
  for (i = l->count - 1; i >= 0; i--) {
    if (own ? l->fences[i].time > accept : l->fences[i].time >= accept) continue;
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
  uint64_t a = list_last_cover(&core_fences[core], accept, c, 1);
  uint64_t b = list_last_cover(&all_fences, accept, c, 0);
  uint64_t d = bcast_last_cover(resp, c);
  if (b > a) a = b;
  return d > a ? d : a;
}

// Walk enumeration

// G-stage access kinds besides the ACC_ codes: the read of a VS-stage PTE
#define ACC_IMPLICIT 8

// Effective size of a G-stage Bare translation, larger than any page
#define SZ_NONE 7

#define MAX_G_OUT 32
#define MAX_CAND 64

typedef struct {
  int core;
  uint64_t va;
  int access;
  int priv;
  int virt;
  uint64_t satp;
  uint64_t vsatp;
  uint64_t hgatp;
  int status;
  uint64_t accept;
  uint64_t resp;
  int exact;  // one walk at time resp, latest versions only

  int s_levels;  // first stage (satp, or vsatp when V=1), 0 for Bare
  int g_levels;  // G-stage, 0 for Bare
  uint32_t asid;
  uint32_t vmid;
  uint64_t s_root;
  uint64_t g_root;
  int pbmte_s;
  int pbmte_g;
  int sum;
  int mxr_s;
  int mxr_g;
  int adue_s;
  int adue_g;
  uint64_t lo_prune;  // no item's window starts earlier
  int sibling;        // a NAPOT sibling PTE is being tried, whose fences are those of its own region
  uint64_t sibling_vpn;
  uint64_t lo_pmp;

  ist_ad_update_t plan[IST_MAX_AD_UPDATES];  // A/D updates of the path being walked
  int plan_count;
  ist_ad_update_t result_plan[IST_MAX_AD_UPDATES];
  int result_plan_count;

  ist_result_t results[MAX_RESULTS];
  int count;
} walk_t;

static int svadu_enabled;

void ist_model_set_svadu(int enable) { svadu_enabled = enable; }

static void add_result(walk_t *w, const ist_result_t *r) {
  int i;
  for (i = 0; i < w->count; i++)
    if (!memcmp(&w->results[i], r, sizeof(*r))) return;
  if (w->count == 0 && w->exact) {
    memcpy(w->result_plan, w->plan, sizeof(w->plan));
    w->result_plan_count = w->plan_count;
  }
  if (w->count < MAX_RESULTS) w->results[w->count++] = *r;
}

static void add_fault(walk_t *w, int cause) {
  ist_result_t r;
  memset(&r, 0, sizeof(r));
  r.fault = 1;
  r.cause = cause;
  add_result(w, &r);
}

static int guest_cause(int access) {
  if (access == ACC_FETCH) return 20;
  if (access == ACC_STORE || access == ACC_AMO) return 23;
  return 21;
}

static void add_guest(walk_t *w, uint64_t gpa, int implicit_access, int implicit_write) {
  ist_result_t r;
  memset(&r, 0, sizeof(r));
  r.fault = 1;
  r.cause = guest_cause(w->access);
  r.gpa = gpa & PA_MASK;
  r.implicit_access = implicit_access;
  r.implicit_write = implicit_write;
  add_result(w, &r);
}

static void add_ok(walk_t *w, uint64_t pa, int size, int pbmt) {
  ist_result_t r;
  memset(&r, 0, sizeof(r));
  r.pa = pa & PA_MASK;
  r.size = size;
  r.pbmt = pbmt;
  add_result(w, &r);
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

static int is_store(int access) { return access == ACC_STORE || access == ACC_AMO; }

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

static int level_size(int level, uint64_t pte) {
  if (level == 0) return (pte & PTE_N) ? SZ_64K : SZ_4K;
  return level == 1 ? SZ_2M : level == 2 ? SZ_1G : SZ_512G;
}

// Address inside a leaf's page
static uint64_t leaf_addr(uint64_t ppn, int level, int size, uint64_t in) {
  uint64_t low;
  if (size == SZ_64K) return ((ppn & ~0xfull) << 12) | (in & 0xffff);
  low = (1ull << (12 + 9 * level)) - 1;
  return ((ppn << 12) & ~low) | (in & low);
}

// Does an item valid over [start, end) overlap the window [lo, resp]
static int overlaps(uint64_t start, uint64_t end, uint64_t lo, uint64_t resp) { return end > lo && start <= resp; }

static uint64_t item_lo(walk_t *w, int stage, int leaf, uint64_t vpn, int size, int global) {
  cover_t c;
  memset(&c, 0, sizeof(c));
  c.stage = stage;
  c.leaf = leaf;
  c.vpn = vpn;
  c.mask = leaf ? size_mask(size) : ~0ull;
  c.global = global;
  c.asid = w->asid;
  c.vmid = w->vmid;
  c.virt = w->virt;
  c.nested = w->virt && w->g_levels != 0;
  return last_cover(w->core, w->accept, w->resp, &c);
}

static int first_item(walk_t *w) { return w->virt ? IT_VS : IT_S; }

// Possible PMP verdicts of one access: bit 0 allowed, bit 1 denied
static int pmp_verdicts(walk_t *w, uint64_t addr, int perm) {
  pmp_history_t *h = &pmp_hist[w->core];
  pmp_state_t none;
  int verdicts = 0;
  int i;
  memset(&none, 0, sizeof(none));
  for (i = -1; i < h->count; i++) {
    uint64_t start = i < 0 ? 0 : h->versions[i].time;
    uint64_t end = i + 1 < h->count ? h->versions[i + 1].time : ~0ull;
    const pmp_state_t *s = i < 0 ? &none : &h->versions[i].state;
    int hit = w->exact ? (start <= w->resp && end > w->resp) : overlaps(start, end, w->lo_pmp, w->resp);
    if (start == end || !hit) continue;
    verdicts |= pmp_allows(s, addr, perm) ? 1 : 2;
  }
  return verdicts;
}

// Versions of one PTE that a walk may read, newest first
typedef struct {
  uint64_t pte;
  int resp;
  uint64_t start;
  uint64_t end;
} cand_t;

static int pte_candidates(walk_t *w, uint64_t addr, cand_t *out) {
  word_t *word = mem_find(addr, 0);
  int n = 0;
  int i;

  // A PTE that this walk has already updated is read as updated
  for (i = w->plan_count - 1; i >= 0; i--) {
    if (w->plan[i].addr == addr) {
      out[0].pte = w->plan[i].new_pte;
      out[0].resp = RESP_OKAY;
      out[0].start = 0;
      out[0].end = ~0ull;
      return 1;
    }
  }

  if (!word || !word->count) {
    out[0].pte = 0;
    out[0].resp = RESP_OKAY;
    out[0].start = 0;
    out[0].end = ~0ull;
    return 1;
  }
  if (w->exact) {
    for (i = word->count - 1; i >= 0; i--)
      if (word->versions[i].time <= w->resp) break;
    out[0].pte = i < 0 ? 0 : word->versions[i].data;
    out[0].resp = i < 0 ? RESP_OKAY : word->versions[i].resp;
    out[0].start = 0;
    out[0].end = ~0ull;
    return 1;
  }
  for (i = word->count - 1; i >= 0 && n < MAX_CAND; i--) {
    uint64_t start = word->versions[i].time;
    uint64_t end = i + 1 < word->count ? word->versions[i + 1].time : ~0ull;
    if (!overlaps(start, end, w->lo_prune, w->resp)) continue;
    out[n].pte = word->versions[i].data;
    out[n].resp = word->versions[i].resp;
    out[n].start = start;
    out[n].end = end;
    n++;
  }
  if (n < MAX_CAND && word->versions[0].time > 0 && overlaps(0, word->versions[0].time, w->lo_prune, w->resp)) {
    out[n].pte = 0;
    out[n].resp = RESP_OKAY;
    out[n].start = 0;
    out[n].end = word->versions[0].time;
    n++;
  }
  return n;
}

static int plan_push(walk_t *w, uint64_t addr, uint64_t old_pte, uint64_t new_pte) {
  if (w->plan_count == IST_MAX_AD_UPDATES) return 0;
  w->plan[w->plan_count].addr = addr;
  w->plan[w->plan_count].old_pte = old_pte;
  w->plan[w->plan_count].new_pte = new_pte;
  w->plan_count++;
  return 1;
}

static int pte_reserved(uint64_t pte, int pbmte) {
  int pbmt = (int)((pte >> PTE_PBMT_SHIFT) & 3);
  return (!(pte & PTE_R) && (pte & PTE_W)) || ((pte >> 54) & 0x7f) || pbmt == 3 || (pbmt && !pbmte);
}

static int nonleaf_bad(uint64_t pte, int level) {
  return level == 0 || (pte & (PTE_D | PTE_A | PTE_U | PTE_N)) || ((pte >> PTE_PBMT_SHIFT) & 3);
}

static int leaf_bad(uint64_t pte, int level) {
  uint64_t ppn = (pte >> PTE_PPN_SHIFT) & ((1ull << 44) - 1);
  if ((pte & PTE_N) && (level != 0 || (ppn & 0xf) != 0x8)) return 1;
  return level > 0 && (ppn & ((1ull << (9 * level)) - 1));
}

// G-stage translation of one GPA, as a list of outcomes

enum { GO_OK, GO_GUEST, GO_ACCESS };

typedef struct {
  int kind;
  uint64_t hpa;
  int size;
  int pbmt;
  uint64_t leaf_addr;  // the G leaf, for the implicit store of a VS-stage A/D update
  uint64_t leaf_pte;
  int has_update;
  ist_ad_update_t update;
} g_out_t;

typedef struct {
  g_out_t out[MAX_G_OUT];
  int count;
} g_list_t;

static void g_push(g_list_t *l, const g_out_t *o) {
  int i;
  for (i = 0; i < l->count; i++)
    if (!memcmp(&l->out[i], o, sizeof(*o))) return;
  if (l->count < MAX_G_OUT) l->out[l->count++] = *o;
}

static void g_push_kind(g_list_t *l, int kind) {
  g_out_t o;
  memset(&o, 0, sizeof(o));
  o.kind = kind;
  g_push(l, &o);
}

static void g_level(walk_t *w, uint64_t gpa, int acc, int level, uint64_t table, g_list_t *l);

static void g_pte(walk_t *w, uint64_t gpa, int acc, int level, uint64_t addr, const cand_t *c, g_list_t *l) {
  uint64_t pte = c->pte;
  uint64_t gvpn = gpa >> 12;
  uint64_t ppn = (pte >> PTE_PPN_SHIFT) & ((1ull << 44) - 1);
  int fault_ok = overlaps(c->start, c->end, item_lo(w, IT_G, 1, gvpn, SZ_4K, 0), w->resp);
  int size;
  int ok;
  int store = is_store(acc);
  g_out_t o;

  if (c->resp != RESP_OKAY) {
    if (fault_ok) g_push_kind(l, GO_ACCESS);
    return;
  }
  if (!(pte & PTE_V) || pte_reserved(pte, w->pbmte_g)) {
    if (fault_ok) g_push_kind(l, GO_GUEST);
    return;
  }

  // Pointer to the next level
  if (!(pte & (PTE_R | PTE_X))) {
    if (nonleaf_bad(pte, level)) {
      if (fault_ok) g_push_kind(l, GO_GUEST);
      return;
    }
    if (overlaps(c->start, c->end, item_lo(w, IT_G, 0, gvpn, SZ_4K, 0), w->resp))
      g_level(w, gpa, acc, level - 1, ppn << 12, l);
    return;
  }

  // Leaf, checked as a U-mode access
  if (leaf_bad(pte, level)) {
    if (fault_ok) g_push_kind(l, GO_GUEST);
    return;
  }
  size = level_size(level, pte);
  if (!overlaps(c->start, c->end, item_lo(w, IT_G, 1, gvpn, size, 0), w->resp)) return;
  switch (acc) {
    case ACC_FETCH:
    case ACC_HLVX:
      ok = (pte & PTE_X) != 0;
      break;
    case ACC_LOAD:
      ok = (pte & PTE_R) || ((pte & PTE_X) && w->mxr_g);
      break;
    case ACC_IMPLICIT:
      // MXR is for explicit loads, so a VS-stage table page needs R
      ok = (pte & PTE_R) != 0;
      break;
    default:
      ok = (pte & PTE_W) != 0;
      break;
  }
  if (!ok || !(pte & PTE_U)) {
    g_push_kind(l, GO_GUEST);
    return;
  }

  memset(&o, 0, sizeof(o));
  o.kind = GO_OK;
  o.leaf_addr = addr;
  o.leaf_pte = pte;
  if (!(pte & PTE_A) || (store && !(pte & PTE_D))) {
    int verdicts;
    if (!w->adue_g) {
      g_push_kind(l, GO_GUEST);
      return;
    }
    if (update_denied(addr)) {
      g_push_kind(l, GO_ACCESS);
      return;
    }
    verdicts = pmp_verdicts(w, addr, 2);
    if (verdicts & 2) g_push_kind(l, GO_ACCESS);
    if (!(verdicts & 1)) return;
    o.has_update = 1;
    o.update.addr = addr;
    o.update.old_pte = pte;
    o.update.new_pte = pte | PTE_A | (store ? PTE_D : 0);
    o.leaf_pte = o.update.new_pte;
  }
  o.hpa = leaf_addr(ppn, level, size, gpa) & PA_MASK;
  o.size = size;
  o.pbmt = (int)((pte >> PTE_PBMT_SHIFT) & 3);
  g_push(l, &o);
}

static void g_level(walk_t *w, uint64_t gpa, int acc, int level, uint64_t table, g_list_t *l) {
  uint64_t index_mask = level == w->g_levels - 1 ? 0x7ff : 0x1ff;
  uint64_t addr = (table + ((gpa >> (12 + 9 * level)) & index_mask) * 8) & PA_MASK;
  cand_t cands[MAX_CAND];
  int verdicts;
  int n;
  int i;

  if (!pma_memory(addr)) {
    g_push_kind(l, GO_ACCESS);
    return;
  }
  verdicts = pmp_verdicts(w, addr, 1);
  if (verdicts & 2) g_push_kind(l, GO_ACCESS);
  if (!(verdicts & 1)) return;
  n = pte_candidates(w, addr, cands);
  for (i = 0; i < n; i++) g_pte(w, gpa, acc, level, addr, &cands[i], l);
}

// GPA bits above 41 (Sv39x4) or 50 (Sv48x4) must be zero
static void g_translate(walk_t *w, uint64_t gpa, int acc, g_list_t *l) {
  l->count = 0;
  if (!w->g_levels) {
    g_out_t o;
    if (gpa >> 56) {
      g_push_kind(l, GO_ACCESS);
      return;
    }
    memset(&o, 0, sizeof(o));
    o.kind = GO_OK;
    o.hpa = gpa;
    o.size = SZ_NONE;
    g_push(l, &o);
    return;
  }
  if (gpa >> (12 + 9 * w->g_levels + 2)) {
    g_push_kind(l, GO_GUEST);
    return;
  }
  g_level(w, gpa, acc, w->g_levels - 1, w->g_root, l);
}

// First stage: satp for V=0, vsatp for V=1, with every table access translated by
// the G-stage when V=1

static void s_level(walk_t *w, int level, uint64_t table, int global);

static void s_final(walk_t *w, uint64_t gpa, int size, int pbmt) {
  g_list_t l;
  int saved = w->plan_count;
  int i;
  if (!w->virt) {
    add_ok(w, gpa, size, pbmt);
    return;
  }
  g_translate(w, gpa, w->access, &l);
  for (i = 0; i < l.count; i++) {
    const g_out_t *o = &l.out[i];
    w->plan_count = saved;
    if (o->kind == GO_GUEST) {
      add_guest(w, gpa, 0, 0);
    } else if (o->kind == GO_ACCESS) {
      add_fault(w, access_cause(w->access));
    } else {
      if (o->has_update) plan_push(w, o->update.addr, o->update.old_pte, o->update.new_pte);
      add_ok(w, o->hpa, o->size < size ? o->size : size, pbmt ? pbmt : o->pbmt);
    }
  }
  w->plan_count = saved;
}

// One version of the first-stage PTE at this level. pte_gpa is its guest physical
// address, hpa where it was read, and table the G-stage outcome that mapped it.
static void s_pte(walk_t *w, int level, uint64_t pte_gpa, uint64_t hpa, const g_out_t *table, const cand_t *c,
                  int global) {
  int access = w->access;
  int store = is_store(access);
  uint64_t pte = c->pte;
  int pbmt = (int)((pte >> PTE_PBMT_SHIFT) & 3);
  uint64_t ppn = (pte >> PTE_PPN_SHIFT) & ((1ull << 44) - 1);
  uint64_t vpn = w->sibling ? w->sibling_vpn : w->va >> 12;
  int item = first_item(w);
  int leaf_global = global || (pte & PTE_G);
  int fault_ok = overlaps(c->start, c->end, item_lo(w, item, 1, vpn, SZ_4K, global), w->resp);
  int saved = w->plan_count;
  uint64_t gpa;
  int size;
  int ok;

  // Faults that no cached entry can hold are checked against the 4 KiB window
  if (c->resp != RESP_OKAY) {
    if (fault_ok) add_fault(w, access_cause(access));
    return;
  }
  if (!(pte & PTE_V) || pte_reserved(pte, w->pbmte_s)) {
    if (fault_ok) add_fault(w, page_cause(access));
    return;
  }

  // Pointer to the next level
  if (!(pte & (PTE_R | PTE_X))) {
    if (nonleaf_bad(pte, level)) {
      if (fault_ok) add_fault(w, page_cause(access));
      return;
    }
    if (overlaps(c->start, c->end, item_lo(w, item, 0, vpn, SZ_4K, leaf_global), w->resp))
      s_level(w, level - 1, ppn << 12, leaf_global);
    return;
  }

  // Leaf encoding
  if (leaf_bad(pte, level)) {
    if (fault_ok) add_fault(w, page_cause(access));
    return;
  }
  size = level_size(level, pte);
  if (!overlaps(c->start, c->end, item_lo(w, item, 1, vpn, size, leaf_global), w->resp)) return;

  // Privilege, then R, W and X
  if (w->priv == PRIV_U)
    ok = (pte & PTE_U) != 0;
  else if (access == ACC_FETCH)
    ok = !(pte & PTE_U);
  else
    ok = !(pte & PTE_U) || w->sum;
  if (ok) {
    switch (access) {
      case ACC_FETCH:
      case ACC_HLVX:
        ok = (pte & PTE_X) != 0;
        break;
      case ACC_LOAD:
        ok = (pte & PTE_R) || ((pte & PTE_X) && w->mxr_s);
        break;
      default:
        ok = (pte & PTE_W) != 0;
        break;
    }
  }
  if (!ok) {
    add_fault(w, page_cause(access));
    return;
  }

  // A and D: Svade faults, or Svadu updates. A VS-stage update is an implicit store,
  // so the G leaf of its table page needs W and gets D first.
  if (!(pte & PTE_A) || (store && !(pte & PTE_D))) {
    int verdicts;
    if (!w->adue_s) {
      add_fault(w, page_cause(access));
      return;
    }
    if (w->virt && w->g_levels) {
      if (!(table->leaf_pte & PTE_W)) {
        add_guest(w, pte_gpa, 1, 1);
        return;
      }
      if (!(table->leaf_pte & PTE_D)) {
        if (!w->adue_g) {
          add_guest(w, pte_gpa, 1, 1);
          return;
        }
        if (update_denied(table->leaf_addr)) {
          add_fault(w, access_cause(access));
          return;
        }
        verdicts = pmp_verdicts(w, table->leaf_addr, 2);
        if (verdicts & 2) add_fault(w, access_cause(access));
        if (!(verdicts & 1)) return;
        plan_push(w, table->leaf_addr, table->leaf_pte, table->leaf_pte | PTE_D);
      }
    }
    if (update_denied(hpa)) {
      add_fault(w, access_cause(access));
      w->plan_count = saved;
      return;
    }
    verdicts = pmp_verdicts(w, hpa, 2);
    if (verdicts & 2) add_fault(w, access_cause(access));
    if (!(verdicts & 1)) {
      w->plan_count = saved;
      return;
    }
    plan_push(w, hpa, pte, pte | PTE_A | (store ? PTE_D : 0));
  }

  gpa = leaf_addr(ppn, level, size, w->va);
  s_final(w, gpa, size, pbmt);
  w->plan_count = saved;
}

// An L1 keeps the whole 64 KiB of a NAPOT leaf that a walk of another 4 KiB region
// of the range found, so any NAPOT leaf among the sixteen PTEs of the range may
// answer a request without its own PTE being read. hpa is where the own PTE sits.
// A sibling's old value stays usable until a fence covers the sibling's region,
// because the old translation is only certain to be gone once every region of the
// range has been fenced.
static void s_napot_siblings(walk_t *w, uint64_t pte_gpa, uint64_t hpa, const g_out_t *table, int global) {
  uint64_t own = (w->va >> 12) & 0x1ff;
  uint64_t j;
  int i;
  for (j = own & ~0xfull; j < (own & ~0xfull) + 16; j++) {
    uint64_t addr = (hpa - own * 8 + j * 8) & PA_MASK;
    word_t *word;
    if (j == own || !pma_memory(addr) || !(pmp_verdicts(w, addr, 1) & 1)) continue;
    word = mem_find(addr, 0);
    if (!word) continue;
    for (i = 0; i < word->count; i++) {
      cand_t c;
      uint64_t pte = word->versions[i].data;
      c.pte = pte;
      c.resp = RESP_OKAY;
      c.start = word->versions[i].time;
      c.end = i + 1 < word->count ? word->versions[i + 1].time : ~0ull;
      if (word->versions[i].resp != RESP_OKAY || !overlaps(c.start, c.end, w->lo_prune, w->resp)) continue;
      if (!(pte & PTE_V) || !(pte & PTE_N) || !(pte & (PTE_R | PTE_X)) || ((pte >> PTE_PPN_SHIFT) & 0xf) != 0x8)
        continue;
      w->sibling = 1;
      w->sibling_vpn = ((w->va >> 12) & ~0xfull) | (j & 0xf);
      s_pte(w, 0, pte_gpa, hpa, table, &c, global);
      w->sibling = 0;
    }
  }
}

static void s_level(walk_t *w, int level, uint64_t table, int global) {
  uint64_t pte_gpa = table + ((w->va >> (12 + 9 * level)) & 0x1ff) * 8;
  g_list_t l;
  int saved = w->plan_count;
  int i;

  if (w->virt) {
    g_translate(w, pte_gpa, ACC_IMPLICIT, &l);
  } else {
    memset(&l.out[0], 0, sizeof(l.out[0]));
    l.out[0].kind = GO_OK;
    l.out[0].hpa = pte_gpa & PA_MASK;
    l.count = 1;
  }

  for (i = 0; i < l.count; i++) {
    const g_out_t *o = &l.out[i];
    cand_t cands[MAX_CAND];
    uint64_t hpa = o->hpa;
    int verdicts;
    int n;
    int j;
    w->plan_count = saved;
    if (o->kind == GO_GUEST) {
      add_guest(w, pte_gpa, 1, 0);
      continue;
    }
    if (o->kind == GO_ACCESS || !pma_memory(hpa)) {
      add_fault(w, access_cause(w->access));
      continue;
    }
    if (o->has_update) plan_push(w, o->update.addr, o->update.old_pte, o->update.new_pte);
    if (level == 0 && !w->exact) s_napot_siblings(w, pte_gpa, hpa, o, global);
    verdicts = pmp_verdicts(w, hpa, 1);
    if (verdicts & 2) add_fault(w, access_cause(w->access));
    if (!(verdicts & 1)) continue;
    n = pte_candidates(w, hpa, cands);
    for (j = 0; j < n; j++) s_pte(w, level, pte_gpa, hpa, o, &cands[j], global);
  }
  w->plan_count = saved;
}

static int mode_levels(uint64_t atp) {
  int mode = (int)(atp >> 60);
  return mode == 8 ? 3 : mode == 9 ? 4 : 0;
}

static uint64_t min_u64(uint64_t a, uint64_t b) { return a < b ? a : b; }

static void walk_all(walk_t *w) {
  cover_t c;
  uint64_t top;
  int vbits;

  w->count = 0;
  w->plan_count = 0;
  w->result_plan_count = 0;
  if (w->priv == PRIV_M) w->virt = 0;
  w->s_levels = mode_levels(w->virt ? w->vsatp : w->satp);
  w->g_levels = w->virt ? mode_levels(w->hgatp) : 0;

  // Untranslated
  if (w->priv == PRIV_M || (w->s_levels == 0 && w->g_levels == 0)) {
    if (w->va >> 56)
      add_fault(w, access_cause(w->access));
    else
      add_ok(w, w->va, SZ_4K, 0);
    return;
  }

  // Context and status
  if (w->virt) {
    w->asid = (uint32_t)(w->vsatp >> 44) & 0xffff;
    w->vmid = (uint32_t)(w->hgatp >> 44) & 0x3fff;
    w->s_root = (w->vsatp & ((1ull << 44) - 1)) << 12;
    w->g_root = (w->hgatp & ((1ull << 44) - 1) & ~3ull) << 12;
    w->pbmte_s = (w->status & ST_H_PBMTE) && (w->status & ST_M_PBMTE);
    w->sum = (w->status & ST_VSUM) != 0;
    w->mxr_s = (w->status & (ST_MXR | ST_VMXR)) != 0;
    w->adue_s = svadu_enabled && (w->status & ST_H_ADUE) && (w->status & ST_M_ADUE);
  } else {
    w->asid = (uint32_t)(w->satp >> 44) & 0xffff;
    w->vmid = 0;
    w->s_root = (w->satp & ((1ull << 44) - 1)) << 12;
    w->pbmte_s = (w->status & ST_M_PBMTE) != 0;
    w->sum = (w->status & ST_SUM) != 0;
    w->mxr_s = (w->status & ST_MXR) != 0;
    w->adue_s = svadu_enabled && (w->status & ST_M_ADUE);
  }
  w->pbmte_g = (w->status & ST_M_PBMTE) != 0;
  w->mxr_g = (w->status & ST_MXR) != 0;
  w->adue_g = svadu_enabled && (w->status & ST_M_ADUE);

  // Window bounds: a fence that covers a global non-leaf item covers every item of its stage
  memset(&c, 0, sizeof(c));
  w->lo_prune = ~0ull;
  if (w->s_levels) w->lo_prune = min_u64(w->lo_prune, item_lo(w, first_item(w), 0, 0, SZ_4K, 1));
  if (w->g_levels) w->lo_prune = min_u64(w->lo_prune, item_lo(w, IT_G, 0, 0, SZ_4K, 1));
  w->lo_pmp = item_lo(w, IT_PMP, 0, 0, SZ_4K, 1);

  // Guest physical address equals the VA when vsatp is Bare. A VA wider than the G
  // stage answers gpa 0, never a truncated address.
  if (w->s_levels == 0) {
    if (w->va >> (14 + 9 * w->g_levels))
      add_guest(w, 0, 0, 0);
    else
      s_final(w, w->va, SZ_NONE, 0);
    return;
  }

  vbits = 12 + 9 * w->s_levels;
  top = w->va >> (vbits - 1);
  if (top != 0 && top != (~0ull >> (vbits - 1))) {
    add_fault(w, page_cause(w->access));
    return;
  }
  s_level(w, w->s_levels - 1, w->s_root, 0);
}

static walk_t walk_state;
static char message[8192];

static void walk_setup(walk_t *w, int core, uint64_t va, int access, int priv, int virt, uint64_t satp,
                       uint64_t vsatp, uint64_t hgatp, int status) {
  memset(w, 0, sizeof(*w));
  w->core = core;
  w->va = va;
  w->access = access;
  w->priv = priv;
  w->virt = virt;
  w->satp = satp;
  w->vsatp = vsatp;
  w->hgatp = hgatp;
  w->status = status;
}

void ist_model_translate_full(int core, uint64_t va, int access, int priv, int virt, uint64_t satp, uint64_t vsatp,
                              uint64_t hgatp, int status, uint64_t now, ist_result_t *res) {
  walk_t *w = &walk_state;
  walk_setup(w, core, va, access, priv, virt, satp, vsatp, hgatp, status);
  w->accept = now + 1;
  w->resp = now;
  w->exact = 1;
  walk_all(w);
  if (w->count != 1) fprintf(stderr, "ist_model: exact walk gave %d results\n", w->count);
  *res = w->results[0];
}

void ist_model_translate(int core, uint64_t va, int access, int priv, uint64_t satp, int status, uint64_t now,
                         ist_result_t *res) {
  ist_model_translate_full(core, va, access, priv, 0, satp, 0, 0, status, now, res);
}

void ist_model_expect_full(int core, uint64_t va, int access, int priv, int virt, uint64_t satp, uint64_t vsatp,
                           uint64_t hgatp, int status, uint64_t now, int *fault, int *cause, uint64_t *pa, int *size,
                           int *pbmt, uint64_t *gpa, int *implicit_access, int *implicit_write) {
  ist_result_t r;
  ist_model_translate_full(core, va, access, priv, virt, satp, vsatp, hgatp, status, now, &r);
  *fault = r.fault;
  *cause = r.cause;
  *pa = r.pa;
  *size = r.size;
  *pbmt = r.pbmt;
  *gpa = r.gpa;
  *implicit_access = r.implicit_access;
  *implicit_write = r.implicit_write;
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

int ist_model_ad_count(void) { return walk_state.result_plan_count; }

void ist_model_ad_get(int index, ist_ad_update_t *update) {
  if (index >= 0 && index < walk_state.result_plan_count)
    *update = walk_state.result_plan[index];
  else
    memset(update, 0, sizeof(*update));
}

void ist_model_ad_fields(int index, uint64_t *addr, uint64_t *old_pte, uint64_t *new_pte) {
  ist_ad_update_t u;
  ist_model_ad_get(index, &u);
  *addr = u.addr;
  *old_pte = u.old_pte;
  *new_pte = u.new_pte;
}

void ist_model_apply_ad(uint64_t time) {
  int i;
  for (i = 0; i < walk_state.result_plan_count; i++)
    ist_mem_write(walk_state.result_plan[i].addr, walk_state.result_plan[i].new_pte, time);
}

static int append_result(char *p, size_t room, const ist_result_t *r) {
  if (r->fault && (r->cause == 20 || r->cause == 21 || r->cause == 23))
    return snprintf(p, room, " {fault cause %d gpa %014llx implicit %d write %d}", r->cause,
                    (unsigned long long)r->gpa, r->implicit_access, r->implicit_write);
  if (r->fault) return snprintf(p, room, " {fault cause %d}", r->cause);
  return snprintf(p, room, " {pa %014llx size %d pbmt %d}", (unsigned long long)r->pa, r->size, r->pbmt);
}

static int result_matches(const ist_result_t *r, const ist_result_t *seen) {
  if (seen->fault != r->fault || seen->gpa != r->gpa || seen->implicit_access != r->implicit_access ||
      seen->implicit_write != r->implicit_write)
    return 0;
  if (seen->fault) return seen->cause == r->cause && seen->pa == 0;
  return seen->pa == r->pa && seen->size == r->size && seen->pbmt == r->pbmt;
}

int ist_model_check_full(int core, uint64_t va, int access, int priv, int virt, uint64_t satp, uint64_t vsatp,
                         uint64_t hgatp, int status, uint64_t accept, uint64_t resp, int fault, int cause, uint64_t pa,
                         int size, int pbmt, uint64_t gpa, int implicit_access, int implicit_write) {
  walk_t *w = &walk_state;
  ist_result_t seen;
  int i;
  size_t used;
  walk_setup(w, core, va, access, priv, virt, satp, vsatp, hgatp, status);
  w->accept = accept;
  w->resp = resp;
  walk_all(w);
  memset(&seen, 0, sizeof(seen));
  seen.fault = fault;
  seen.cause = cause;
  seen.pa = pa;
  seen.size = size;
  seen.pbmt = pbmt;
  seen.gpa = gpa;
  seen.implicit_access = implicit_access;
  seen.implicit_write = implicit_write;
  for (i = 0; i < w->count; i++)
    if (result_matches(&w->results[i], &seen)) return 0;
  used = (size_t)snprintf(message, sizeof(message), "core %d va %016llx access %d priv %d", core,
                          (unsigned long long)va, access, priv);
  if (virt)
    used += (size_t)snprintf(message + used, sizeof(message) - used, " V=1 vsatp %016llx hgatp %016llx",
                             (unsigned long long)vsatp, (unsigned long long)hgatp);
  else
    used += (size_t)snprintf(message + used, sizeof(message) - used, " satp %016llx", (unsigned long long)satp);
  used += (size_t)snprintf(message + used, sizeof(message) - used, " expected");
  for (i = 0; i < w->count && used < sizeof(message) - 128; i++)
    used += (size_t)append_result(message + used, sizeof(message) - used, &w->results[i]);
  used += (size_t)snprintf(message + used, sizeof(message) - used, " seen");
  if (fault)
    snprintf(message + used, sizeof(message) - used, " {fault cause %d pa %014llx gpa %014llx implicit %d write %d}",
             cause, (unsigned long long)pa, (unsigned long long)gpa, implicit_access, implicit_write);
  else
    snprintf(message + used, sizeof(message) - used, " {pa %014llx size %d pbmt %d gpa %014llx implicit %d write %d}",
             (unsigned long long)pa, size, pbmt, (unsigned long long)gpa, implicit_access, implicit_write);
  return 1;
}

int ist_model_check(int core, uint64_t va, int access, int priv, uint64_t satp, int status, uint64_t accept,
                    uint64_t resp, int fault, int cause, uint64_t pa, int size, int pbmt) {
  return ist_model_check_full(core, va, access, priv, 0, satp, 0, 0, status, accept, resp, fault, cause, pa, size,
                              pbmt, 0, 0, 0);
}

const char *ist_model_message(void) { return message; }

// Page-table construction

static uint64_t pool_next = 0x10000000ull;
static uint64_t pool_limit = 0x20000000ull;
static uint64_t guest_next = 0x1c000000000ull;
static uint64_t guest_limit = 0x1c040000000ull;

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

uint64_t ist_pt_alloc_root(int x4, uint64_t time) {
  uint64_t root;
  if (!x4) return ist_pt_alloc(time);
  pool_next = (pool_next + 0x3fff) & ~0x3fffull;
  root = ist_pt_alloc(time);
  ist_pt_alloc(time);
  ist_pt_alloc(time);
  ist_pt_alloc(time);
  return root;
}

static uint64_t pte_next(uint64_t slot, uint64_t time) {
  uint64_t pte = ist_mem_peek(slot);
  if (!(pte & PTE_V) || (pte & (PTE_R | PTE_X))) {
    uint64_t next = ist_pt_alloc(time);
    pte = ((next >> 12) << PTE_PPN_SHIFT) | PTE_V;
    ist_mem_write(slot, pte, time);
  }
  return ((pte >> PTE_PPN_SHIFT) & ((1ull << 44) - 1)) << 12;
}

uint64_t ist_pt_slot(uint64_t root, int levels, uint64_t va, int level, uint64_t time) {
  uint64_t table = root;
  int l;
  for (l = levels - 1; l > level; l--) table = pte_next(table + ((va >> (12 + 9 * l)) & 0x1ff) * 8, time);
  return table + ((va >> (12 + 9 * level)) & 0x1ff) * 8;
}

uint64_t ist_pt_map(uint64_t root, int levels, uint64_t va, int leaf_level, uint64_t pte, uint64_t time) {
  uint64_t slot = ist_pt_slot(root, levels, va, leaf_level, time);
  ist_mem_write(slot, pte, time);
  return slot;
}

static uint64_t g_index(uint64_t gpa, int glevels, int level) {
  return (gpa >> (12 + 9 * level)) & (level == glevels - 1 ? 0x7ff : 0x1ff);
}

uint64_t ist_gpt_slot(uint64_t groot, int glevels, uint64_t gpa, int level, uint64_t time) {
  uint64_t table = groot;
  int l;
  for (l = glevels - 1; l > level; l--) table = pte_next(table + g_index(gpa, glevels, l) * 8, time);
  return table + g_index(gpa, glevels, level) * 8;
}

uint64_t ist_gpt_map(uint64_t groot, int glevels, uint64_t gpa, int leaf_level, uint64_t pte, uint64_t time) {
  uint64_t slot = ist_gpt_slot(groot, glevels, gpa, leaf_level, time);
  ist_mem_write(slot, pte, time);
  return slot;
}

// Latest G-stage mapping of a GPA, ignoring permissions; ~0 when unmapped
uint64_t ist_gpa_to_hpa(uint64_t groot, int glevels, uint64_t gpa) {
  uint64_t table = groot;
  int l;
  if (glevels == 0) return gpa;
  for (l = glevels - 1; l >= 0; l--) {
    uint64_t pte = ist_mem_peek(table + g_index(gpa, glevels, l) * 8);
    uint64_t ppn = (pte >> PTE_PPN_SHIFT) & ((1ull << 44) - 1);
    if (!(pte & PTE_V)) return ~0ull;
    if (pte & (PTE_R | PTE_X)) return leaf_addr(ppn, l, level_size(l, pte), gpa) & PA_MASK;
    table = ppn << 12;
  }
  return ~0ull;
}

void ist_guest_set_pool(uint64_t base, uint64_t limit) {
  guest_next = base;
  guest_limit = limit;
}

uint64_t ist_guest_alloc(uint64_t groot, int glevels, uint64_t time) {
  uint64_t gpa = guest_next;
  uint64_t hpa = ist_pt_alloc(time);
  if (glevels == 0) return hpa;
  if (guest_next + 4096 > guest_limit) {
    fprintf(stderr, "ist_model: guest page-table pool exhausted\n");
    return gpa;
  }
  guest_next += 4096;
  ist_gpt_map(groot, glevels, gpa, 0,
              ((hpa >> 12) << PTE_PPN_SHIFT) | PTE_V | PTE_R | PTE_W | PTE_U | PTE_A | PTE_D, time);
  return gpa;
}

uint64_t ist_vpt_slot(uint64_t vroot, int vlevels, uint64_t groot, int glevels, uint64_t va, int level, uint64_t time) {
  uint64_t table = vroot;
  int l;
  for (l = vlevels - 1; l >= level; l--) {
    uint64_t slot_gpa = table + ((va >> (12 + 9 * l)) & 0x1ff) * 8;
    uint64_t slot = ist_gpa_to_hpa(groot, glevels, slot_gpa);
    uint64_t pte;
    if (slot == ~0ull) {
      fprintf(stderr, "ist_model: VS table at GPA %llx has no G-stage mapping\n", (unsigned long long)slot_gpa);
      return 0;
    }
    if (l == level) return slot;
    pte = ist_mem_peek(slot);
    if (!(pte & PTE_V) || (pte & (PTE_R | PTE_X))) {
      uint64_t next = ist_guest_alloc(groot, glevels, time);
      pte = ((next >> 12) << PTE_PPN_SHIFT) | PTE_V;
      ist_mem_write(slot, pte, time);
    }
    table = ((pte >> PTE_PPN_SHIFT) & ((1ull << 44) - 1)) << 12;
  }
  return 0;
}

uint64_t ist_vpt_map(uint64_t vroot, int vlevels, uint64_t groot, int glevels, uint64_t va, int leaf_level,
                     uint64_t pte, uint64_t time) {
  uint64_t slot = ist_vpt_slot(vroot, vlevels, groot, glevels, va, leaf_level, time);
  ist_mem_write(slot, pte, time);
  return slot;
}

// Guest physical address of the VS-stage table page that holds the PTE of va at level
uint64_t ist_vpt_table_gpa(uint64_t vroot, int vlevels, uint64_t groot, int glevels, uint64_t va, int level) {
  uint64_t table = vroot;
  int l;
  for (l = vlevels - 1; l > level; l--) {
    uint64_t slot = ist_gpa_to_hpa(groot, glevels, table + ((va >> (12 + 9 * l)) & 0x1ff) * 8);
    uint64_t pte = slot == ~0ull ? 0 : ist_mem_peek(slot);
    table = ((pte >> PTE_PPN_SHIFT) & ((1ull << 44) - 1)) << 12;
  }
  return table;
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
  guest_next = 0x1c000000000ull;
  guest_limit = 0x1c040000000ull;
  svadu_enabled = 0;
  atomic_error_count = 0;
}
