/* ISA agreement runtime */
#include "isa_case.h"

#define UART_BASE 0x10000000UL
#define FINISHER_BASE 0x100000UL
#define FINISHER_PASS 0x5555U
#define FINISHER_FAIL 0x3333U

#define DATA_BASE 0x80400000UL
#define DATA_WORDS (0x400000UL / 8)
#define SIGNATURE_LOW 0x537UL
#define SIGNATURE_HIGH 0x00100073UL
#define STORE_MARK 0x5afe000000000000UL

#define KIND_LOAD 0
#define KIND_STORE 1
#define KIND_AMO 2
#define KIND_FETCH 3
#define GADGET_STRIDE 0x10UL
#define CAUSE_BREAKPOINT 3UL
#define CAUSE_ECALL_HS 9UL

/* Causes a VS-mode or VU-mode access hands to HS-mode: access, page and guest-page faults, breakpoints */
#define HS_DELEGATED ((1UL << 1) | (1UL << 3) | (1UL << 5) | (1UL << 7) | (1UL << 12) | (1UL << 13) | \
                      (1UL << 15) | (1UL << 20) | (1UL << 21) | (1UL << 23))

#define MSTATUS_MPP_SHIFT 11
#define MSTATUS_MPP (3UL << MSTATUS_MPP_SHIFT)
#define MSTATUS_SUM (1UL << 18)
#define MSTATUS_MXR (1UL << 19)
#define MSTATUS_SPP (1UL << 8)
#define HSTATUS_SPV (1UL << 7)
#define ENVCFG_ADUE (1UL << 61)
#define ENVCFG_PBMTE (1UL << 62)

#define PMP_NAPOT 0x18UL
#define PMP_READ 0x01UL
#define PMP_ALL 0x1fUL
#define PMP_NO_ACCESS 1
#define PMP_READ_ONLY 2

#define CSR_WRITE(csr, value) __asm__ volatile("csrw " #csr ", %0" ::"r"(value) : "memory")
#define CSR_READ(csr, value) __asm__ volatile("csrr %0, " #csr : "=r"(value)::"memory")

struct isa_trap_result {
  unsigned long a0;
  unsigned long a1;
  unsigned long cause;
  unsigned long tval;
  unsigned long tval2;
  unsigned long epc;
};

struct isa_hs_trap_result {
  struct isa_trap_result trap;
  unsigned long taken;
};

extern struct isa_trap_result isa_result;
extern struct isa_hs_trap_result isa_hs_result;
extern char isa_hs_trap[];
extern void isa_enter(unsigned long gadget, unsigned long va, unsigned long value);
extern char isa_sret[];
void isa_fatal_trap(unsigned long cause, unsigned long epc, unsigned long tval);

static void put_char(char c) {
  volatile unsigned char *uart = (volatile unsigned char *)UART_BASE;
  while ((uart[5] & 0x20) == 0) {
  }
  uart[0] = (unsigned char)c;
}

static void put_text(const char *text) {
  while (*text != 0) put_char(*text++);
}

static void put_hex(unsigned long value) {
  static const char digits[] = "0123456789abcdef";
  char buffer[17];
  int length = 0;
  do {
    buffer[length++] = digits[value & 0xf];
    value >>= 4;
  } while (value != 0);
  while (length > 0) put_char(buffer[--length]);
}

static void put_decimal(unsigned long value) {
  char buffer[21];
  int length = 0;
  do {
    buffer[length++] = (char)('0' + value % 10);
    value /= 10;
  } while (value != 0);
  while (length > 0) put_char(buffer[--length]);
}

static void finish(unsigned code) {
  *(volatile unsigned *)FINISHER_BASE = code;
  for (;;) {
  }
}

void isa_fatal_trap(unsigned long cause, unsigned long epc, unsigned long tval) {
  put_text("runtime trap cause ");
  put_decimal(cause);
  put_text(" epc ");
  put_hex(epc);
  put_text(" tval ");
  put_hex(tval);
  put_text("\n");
  finish(FINISHER_FAIL | (1U << 16));
}

static volatile unsigned long *word_at(unsigned long addr) {
  return (volatile unsigned long *)addr;
}

static unsigned long signature(unsigned long index) {
  return (SIGNATURE_HIGH << 32) | (index << 12) | SIGNATURE_LOW;
}

/* Decode the address whose signature was read, or 0 when it is not one */
static unsigned long signature_addr(unsigned long value) {
  unsigned long index = (value >> 12) & 0xfffffUL;
  if (index >= DATA_WORDS || value != signature(index)) return 0;
  return DATA_BASE + index * 8;
}

static unsigned long find_store(unsigned long mark) {
  for (unsigned long index = 0; index < DATA_WORDS; index++) {
    if (*word_at(DATA_BASE + index * 8) == mark) return DATA_BASE + index * 8;
  }
  return 0;
}

static void fill_memory(void) {
  for (unsigned long index = 0; index < DATA_WORDS; index++) {
    *word_at(DATA_BASE + index * 8) = signature(index);
  }
  for (unsigned long i = 0; i < isa_image_count; i++) *word_at(isa_image[i].addr) = isa_image[i].value;
}

/* Stop the run when a translation CSR did not take the value written */
static void expect_csr(const char *name, unsigned long written, unsigned long read) {
  if (written == read) return;
  put_text("runtime: ");
  put_text(name);
  put_text(" written ");
  put_hex(written);
  put_text(" reads ");
  put_hex(read);
  put_text("\n");
  finish(FINISHER_FAIL | (2U << 16));
}

/* Set the CSRs of one access and clear every cached translation */
static void prepare(const struct isa_access *access) {
  unsigned long status;
  unsigned long vsstatus;
  unsigned long menvcfg = 0;
  unsigned long henvcfg = 0;
  unsigned long pmp_cfg = PMP_ALL << 8;
  unsigned long pmp_addr = 0;
  unsigned long value;

  if (access->adue) menvcfg |= ENVCFG_ADUE;
  if (access->pbmte) menvcfg |= ENVCFG_PBMTE;
  if (access->vs_adue) henvcfg |= ENVCFG_ADUE;
  if (access->vs_pbmte) henvcfg |= ENVCFG_PBMTE;
  CSR_WRITE(0x30a, menvcfg);
  CSR_WRITE(0x60a, henvcfg);
  CSR_READ(0x30a, value);
  expect_csr("menvcfg", menvcfg, value & (ENVCFG_ADUE | ENVCFG_PBMTE));
  CSR_READ(0x60a, value);
  expect_csr("henvcfg", henvcfg, value & (ENVCFG_ADUE | ENVCFG_PBMTE));

  if (access->pmp_kind != 0) {
    pmp_addr = (access->pmp_page >> 2) | 0x1ffUL;
    pmp_cfg |= PMP_NAPOT | (access->pmp_kind == PMP_READ_ONLY ? PMP_READ : 0);
  }
  CSR_WRITE(pmpaddr0, pmp_addr);
  CSR_WRITE(pmpaddr1, ~0UL >> 10);
  CSR_WRITE(pmpcfg0, pmp_cfg);

  CSR_WRITE(satp, access->satp);
  CSR_WRITE(0x280, access->vsatp);
  CSR_WRITE(0x680, access->hgatp);
  CSR_READ(satp, value);
  expect_csr("satp", access->satp, value);
  CSR_READ(0x280, value);
  expect_csr("vsatp", access->vsatp, value);
  CSR_READ(0x680, value);
  expect_csr("hgatp", access->hgatp, value);

  /* Enter a virtualized mode through an SRET in HS-mode, because MRET does not take MPV here */
  CSR_READ(mstatus, status);
  status &= ~(MSTATUS_MPP | MSTATUS_SPP | MSTATUS_SUM | MSTATUS_MXR);
  if (access->virt) {
    CSR_WRITE(medeleg, HS_DELEGATED);
    CSR_WRITE(stvec, (unsigned long)isa_hs_trap);
    status |= 1UL << MSTATUS_MPP_SHIFT;
    if (access->priv != 0) status |= MSTATUS_SPP;
    CSR_WRITE(0x600, HSTATUS_SPV);
    CSR_WRITE(sepc, access->gadget + access->kind * GADGET_STRIDE);
  } else {
    CSR_WRITE(medeleg, 0UL);
    status |= (unsigned long)access->priv << MSTATUS_MPP_SHIFT;
    CSR_WRITE(0x600, 0UL);
  }
  if (access->sum) status |= MSTATUS_SUM;
  if (access->mxr) status |= MSTATUS_MXR;
  CSR_WRITE(mstatus, status);
  CSR_READ(0x200, vsstatus);
  vsstatus &= ~(MSTATUS_SUM | MSTATUS_MXR);
  if (access->vs_sum) vsstatus |= MSTATUS_SUM;
  if (access->vs_mxr) vsstatus |= MSTATUS_MXR;
  CSR_WRITE(0x200, vsstatus);

  /* sfence.vma, hfence.vvma and hfence.gvma, all without operands */
  __asm__ volatile(".word 0x12000073\n.word 0x22000073\n.word 0x62000073" ::: "memory");
}

static void report(unsigned long index, const struct isa_access *access, unsigned long mark) {
  unsigned long expected_epc = access->gadget + access->kind * GADGET_STRIDE + 4;
  unsigned long landed = 0;

  /* Take the trap that HS-mode recorded, with its htval, in place of the ECALL that handed it over */
  if (isa_result.cause == CAUSE_ECALL_HS && isa_hs_result.taken) isa_result = isa_hs_result.trap;
  isa_hs_result.taken = 0;

  if (access->kind == KIND_FETCH) expected_epc = access->va + 4;
  put_decimal(index);
  if (isa_result.cause != CAUSE_BREAKPOINT || isa_result.epc != expected_epc) {
    put_text(" trap ");
    put_decimal(isa_result.cause);
    put_text(" ");
    put_hex(isa_result.tval);
    put_text(" ");
    put_hex(isa_result.tval2);
    put_text("\n");
    return;
  }

  switch (access->kind) {
    case KIND_LOAD:
      landed = signature_addr(isa_result.a1);
      break;
    case KIND_FETCH:
      landed = signature_addr(signature((isa_result.a0 >> 12) & 0xfffffUL));
      break;
    default:
      landed = find_store(mark);
      if (landed != 0) {
        unsigned long index_there = (landed - DATA_BASE) / 8;
        if (access->kind == KIND_AMO && isa_result.a1 != signature(index_there)) landed = 0;
        *word_at(landed) = signature(index_there);
      }
      break;
  }
  put_text(" ok ");
  put_hex(landed);
  put_text("\n");
}

int main(void) {
  unsigned long zero = 0;

  put_text("isa runtime: filling memory\n");
  CSR_WRITE(medeleg, zero);
  CSR_WRITE(mideleg, zero);
  CSR_WRITE(0x602, zero);
  CSR_WRITE(0x603, zero);
  fill_memory();
  put_text("isa runtime: ");
  put_decimal(isa_access_count);
  put_text(" accesses\n");

  for (unsigned long i = 0; i < isa_access_count; i++) {
    const struct isa_access *access = &isa_accesses[i];
    unsigned long mark = STORE_MARK | i;
    unsigned long entry = access->gadget + access->kind * GADGET_STRIDE;
    prepare(access);
    isa_enter(access->virt ? (unsigned long)isa_sret : entry, access->va, mark);
    report(i, access, mark);
    for (unsigned w = 0; w < access->watch_count; w++) {
      put_decimal(i);
      put_text(" pte ");
      put_hex(access->watches[w]);
      put_text(" ");
      put_hex(*word_at(access->watches[w]));
      put_text("\n");
    }

    /* Put back the model's PTE values, so an A bit set speculatively here does not steer later accesses */
    for (unsigned w = 0; w < access->watch_count; w++) *word_at(access->watches[w]) = access->watch_values[w];
  }
  put_text("isa runtime: done\n");
  finish(FINISHER_PASS);
  return 0;
}
