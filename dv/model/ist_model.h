// Isiolo-TLB transaction-level reference model, C side of the DPI
#ifndef IST_MODEL_H
#define IST_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Access types, privileges, page sizes and fence instructions as in ist_pkg
enum { ACC_FETCH = 0, ACC_LOAD = 1, ACC_STORE = 2, ACC_AMO = 3, ACC_HLVX = 4 };
enum { PRIV_U = 0, PRIV_S = 1, PRIV_M = 3 };
enum { SZ_4K = 0, SZ_64K = 1, SZ_2M = 2, SZ_1G = 3, SZ_512G = 4 };
enum {
  FI_SFENCE_VMA = 0,
  FI_HFENCE_VVMA = 1,
  FI_HFENCE_GVMA = 2,
  FI_SINVAL_VMA = 3,
  FI_HINVAL_VVMA = 4,
  FI_HINVAL_GVMA = 5,
  FI_SFENCE_W_INVAL = 6,
  FI_SFENCE_INVAL_IR = 7
};

// Status byte, packed as ist_status_t (sum is bit 7)
enum {
  ST_SUM = 0x80,
  ST_MXR = 0x40,
  ST_VSUM = 0x20,
  ST_VMXR = 0x10,
  ST_M_PBMTE = 0x08,
  ST_H_PBMTE = 0x04,
  ST_M_ADUE = 0x02,
  ST_H_ADUE = 0x01
};

// AXI response codes
enum { RESP_OKAY = 0, RESP_SLVERR = 2, RESP_DECERR = 3 };

#define IST_MAX_CORES 8
#define IST_PMP_ENTRIES 16

// PTE bits
#define PTE_V (1ull << 0)
#define PTE_R (1ull << 1)
#define PTE_W (1ull << 2)
#define PTE_X (1ull << 3)
#define PTE_U (1ull << 4)
#define PTE_G (1ull << 5)
#define PTE_A (1ull << 6)
#define PTE_D (1ull << 7)
#define PTE_N (1ull << 63)
#define PTE_PBMT_SHIFT 61
#define PTE_PPN_SHIFT 10

typedef struct {
  int fault;
  int cause;
  uint64_t pa;
  int size;
  int pbmt;
  uint64_t gpa;         // guest-page faults only
  int implicit_access;  // the fault came from a VS-stage table access
  int implicit_write;   // and that access was an A/D update
} ist_result_t;

// One hardware A/D update, in the order the walk makes it
typedef struct {
  uint64_t addr;  // physical address of the PTE
  uint64_t old_pte;
  uint64_t new_pte;
} ist_ad_update_t;

#define IST_MAX_AD_UPDATES 8

// Model state
void ist_model_clear(void);

// Sparse memory image with a version history per word
void ist_mem_write(uint64_t addr, uint64_t data, uint64_t time);
void ist_mem_set_err(uint64_t addr, int resp, uint64_t time);
int ist_mem_read(uint64_t addr, uint64_t *data);
uint64_t ist_mem_peek(uint64_t addr);
int ist_mem_held(uint64_t addr, uint64_t data, uint64_t time);

// Per-core PMP CSR writes, effective two cycles after the write
void ist_model_pmp_write(int core, int index, int cfg, uint64_t addr, uint64_t time);

// Fences as they complete, and block resets. The H forms take the VMID; without it
// they cover every VMID. The address of the G forms is the GPA itself.
void ist_model_fence_done(int core, int insn, int has_addr, uint64_t addr, int has_asid, int asid, uint64_t time);
void ist_model_fence_done_vmid(int core, int insn, int has_addr, uint64_t addr, int has_asid, int asid, int has_vmid,
                               int vmid, uint64_t time);
void ist_model_broadcast_done(int has_addr, uint64_t addr, int has_asid, int asid, uint64_t time);
// A broadcast command of the given FORM, written at issued and seen complete at completed
void ist_model_broadcast(int form, int has_addr, uint64_t addr, int has_asid, int asid, uint64_t issued,
                         uint64_t completed);
void ist_model_broadcast_vmid(int form, int has_addr, uint64_t addr, int has_asid, int asid, int has_vmid, int vmid,
                              uint64_t issued, uint64_t completed);
// An IOMMU command accepted at accepted and completed at completed. FORM 3 is reserved
// and covers nothing. Returns the status that the completion must carry.
enum { IOMMU_OK = 0, IOMMU_BAD_FORM = 1 };
int ist_model_iommu_done(int form, int has_addr, uint64_t addr, int has_asid, int asid, int has_vmid, int vmid,
                         uint64_t accepted, uint64_t completed);
void ist_model_block_reset(uint64_t time);

// Walk of memory as it stands at time now, with the PMP of that time
void ist_model_translate(int core, uint64_t va, int access, int priv, uint64_t satp, int status, uint64_t now,
                         ist_result_t *res);

void ist_model_expect(int core, uint64_t va, int access, int priv, uint64_t satp, int status, uint64_t now,
                      int *fault, int *cause, uint64_t *pa, int *size, int *pbmt);

// Check one response against every answer the ordering rules allow. Returns 0 on a match.
int ist_model_check(int core, uint64_t va, int access, int priv, uint64_t satp, int status, uint64_t accept,
                    uint64_t resp, int fault, int cause, uint64_t pa, int size, int pbmt);
const char *ist_model_message(void);

// The same for requests of either build, with V, vsatp and hgatp and the guest-fault fields
void ist_model_translate_full(int core, uint64_t va, int access, int priv, int virt, uint64_t satp, uint64_t vsatp,
                              uint64_t hgatp, int status, uint64_t now, ist_result_t *res);
void ist_model_expect_full(int core, uint64_t va, int access, int priv, int virt, uint64_t satp, uint64_t vsatp,
                           uint64_t hgatp, int status, uint64_t now, int *fault, int *cause, uint64_t *pa, int *size,
                           int *pbmt, uint64_t *gpa, int *implicit_access, int *implicit_write);
int ist_model_check_full(int core, uint64_t va, int access, int priv, int virt, uint64_t satp, uint64_t vsatp,
                         uint64_t hgatp, int status, uint64_t accept, uint64_t resp, int fault, int cause, uint64_t pa,
                         int size, int pbmt, uint64_t gpa, int implicit_access, int implicit_write);

// Hardware A/D updating (Svadu). Off by default, so ADUE reads as clear and Svade
// applies to every stage. When on, the last exact translation lists its updates in
// walk order, and ist_model_apply_ad writes them into the memory image.
void ist_model_set_svadu(int enable);
int ist_model_ad_count(void);
void ist_model_ad_get(int index, ist_ad_update_t *update);
void ist_model_apply_ad(uint64_t time);
void ist_model_ad_fields(int index, uint64_t *addr, uint64_t *old_pte, uint64_t *new_pte);

// AtomicCompare errors by PTE address. An update of that PTE is an access fault, as is
// an update of a PTE outside the memory that supports atomics (below 0x80_0000_0000).
void ist_mem_set_atomic_err(uint64_t addr, int resp);
int ist_mem_atomic_err(uint64_t addr);

// Page-table construction for the tests
void ist_pt_set_pool(uint64_t base, uint64_t limit);
uint64_t ist_pt_alloc(uint64_t time);
uint64_t ist_pt_map(uint64_t root, int levels, uint64_t va, int leaf_level, uint64_t pte, uint64_t time);
uint64_t ist_pt_slot(uint64_t root, int levels, uint64_t va, int level, uint64_t time);

// G-stage tables (x4 root of 16 KiB) and VS-stage tables that live in guest physical
// memory. glevels 0 stands for hgatp Bare. VS table pages come from a guest pool and
// are mapped by 4 KiB G leaves with R, W, U, A and D.
uint64_t ist_pt_alloc_root(int x4, uint64_t time);
uint64_t ist_gpt_slot(uint64_t groot, int glevels, uint64_t gpa, int level, uint64_t time);
uint64_t ist_gpt_map(uint64_t groot, int glevels, uint64_t gpa, int leaf_level, uint64_t pte, uint64_t time);
uint64_t ist_gpa_to_hpa(uint64_t groot, int glevels, uint64_t gpa);
void ist_guest_set_pool(uint64_t base, uint64_t limit);
uint64_t ist_guest_alloc(uint64_t groot, int glevels, uint64_t time);
uint64_t ist_vpt_slot(uint64_t vroot, int vlevels, uint64_t groot, int glevels, uint64_t va, int level, uint64_t time);
uint64_t ist_vpt_map(uint64_t vroot, int vlevels, uint64_t groot, int glevels, uint64_t va, int leaf_level,
                     uint64_t pte, uint64_t time);
uint64_t ist_vpt_table_gpa(uint64_t vroot, int vlevels, uint64_t groot, int glevels, uint64_t va, int level);

#ifdef __cplusplus
}
#endif

#endif
