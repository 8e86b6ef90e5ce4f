// Bare-metal side of the QEMU cross-check: installs the tables and runs each access
#include <stdint.h>

struct access {
  uint64_t va;
  uint64_t pc;
  uint64_t satp;
  uint64_t status;
  uint64_t envcfg;
};

struct trap_record {
  uint64_t cause;
  uint64_t tval;
  uint64_t value;
  uint64_t epc;
};

#include "image.h"

#define UART_THR ((volatile uint8_t *)0x10000000ul)
#define FINISHER ((volatile uint32_t *)0x100000ul)
#define FINISH_PASS 0x5555u

#define MSTATUS_MPP (3ull << 11)
#define MSTATUS_MPRV (1ull << 17)
#define MSTATUS_SUM (1ull << 18)
#define MSTATUS_MXR (1ull << 19)

#define OPCODE_LUI 0x37u
#define OPCODE_ADDIW 0x1bu
#define INSN_ECALL 0x00000073u
#define INSN_NOP 0x00000013u
#define REG_A0 10u

uint64_t run_access(uint64_t va, uint64_t pc, struct trap_record *record);

static struct trap_record records[ACCESS_COUNT];

static void put_char(char c) { *UART_THR = (uint8_t)c; }

static void put_string(const char *text) {
  while (*text) {
    put_char(*text++);
  }
}

static void put_hex(uint64_t value) {
  put_string("0x");
  for (int shift = 60; shift >= 0; shift -= 4) {
    put_char("0123456789abcdef"[(value >> shift) & 0xf]);
  }
}

// lui a0 + addiw a0 give the low 32 bits of the stub address, sign-extended
static void write_stub(volatile uint32_t *slot, uint64_t pa) {
  uint32_t value = (uint32_t)pa;
  uint32_t upper = (value + 0x800u) >> 12;
  uint32_t lower = value - (upper << 12);

  slot[0] = (upper << 12) | (REG_A0 << 7) | OPCODE_LUI;
  slot[1] = ((lower & 0xfffu) << 20) | (REG_A0 << 15) | (REG_A0 << 7) | OPCODE_ADDIW;
  slot[2] = INSN_ECALL;
  slot[3] = INSN_NOP;
}

// Every 4 KiB arena page holds self-describing load words in its low half and
// stubs that return their own address in its high half
static void fill_arena(void) {
  for (uint64_t page = ARENA_BASE; page < ARENA_BASE + ARENA_SIZE; page += 4096) {
    volatile uint64_t *words = (volatile uint64_t *)page;
    for (uint64_t index = 0; index < 256; index++) {
      words[index] = (page + index * 8) ^ MARK;
    }
    for (uint64_t slot = 0x800; slot < 0x1000; slot += 16) {
      write_stub((volatile uint32_t *)(page + slot), page + slot);
    }
  }
  __asm__ volatile("fence.i" ::: "memory");
}

static void install_tables(void) {
  for (uint64_t addr = POOL_BASE; addr < POOL_LIMIT; addr += 8) {
    *(volatile uint64_t *)addr = 0;
  }
  for (int index = 0; index < PTE_COUNT; index++) {
    *(volatile uint64_t *)pte_words[index][0] = pte_words[index][1];
  }
  __asm__ volatile("fence rw, rw" ::: "memory");
}

static int count_changed_ptes(void) {
  int changed = 0;
  for (int index = 0; index < PTE_COUNT; index++) {
    if (*(volatile uint64_t *)pte_words[index][0] != pte_words[index][1]) {
      changed++;
    }
  }
  return changed;
}

static void open_pmp(void) {
  uint64_t all = ~0ull;
  uint64_t napot_rwx = 0x1f;
  __asm__ volatile("csrw pmpaddr0, %0" ::"r"(all));
  __asm__ volatile("csrw pmpcfg0, %0" ::"r"(napot_rwx));
  __asm__ volatile("csrw medeleg, zero");
  __asm__ volatile("csrw mideleg, zero");
  __asm__ volatile("csrw mie, zero");
}

static void run_one(const struct access *item, struct trap_record *record) {
  uint64_t clear = MSTATUS_MPP | MSTATUS_MPRV | MSTATUS_SUM | MSTATUS_MXR;
  __asm__ volatile("csrw satp, %0" ::"r"(item->satp));
  __asm__ volatile("csrw menvcfg, %0" ::"r"(item->envcfg));
  __asm__ volatile("csrc mstatus, %0" ::"r"(clear));
  __asm__ volatile("csrs mstatus, %0" ::"r"(item->status));
  __asm__ volatile("sfence.vma zero, zero" ::: "memory");
  run_access(item->va, item->pc, record);
}

int main(void) {
  open_pmp();
  install_tables();
  fill_arena();

  for (int index = 0; index < ACCESS_COUNT; index++) {
    run_one(&access_list[index], &records[index]);
  }
  __asm__ volatile("csrw satp, zero");

  put_string("XCHECK BEGIN\n");
  for (int index = 0; index < ACCESS_COUNT; index++) {
    put_string("A ");
    put_hex((uint64_t)index);
    put_char(' ');
    put_hex(records[index].cause);
    put_char(' ');
    put_hex(records[index].tval);
    put_char(' ');
    put_hex(records[index].value);
    put_char(' ');
    put_hex(records[index].epc);
    put_char('\n');
  }
  put_string("PTE_CHANGED ");
  put_hex((uint64_t)count_changed_ptes());
  put_string("\nXCHECK END\n");

  *FINISHER = FINISH_PASS;
  for (;;) {
  }
}
