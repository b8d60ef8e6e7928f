#ifndef DGF_TEST_H
#define DGF_TEST_H

/* testbench devices */
#define DGF_TOHOST        0x10000000
#define DGF_FROMHOST      0x10000008
#define DGF_INT_CTRL      0x10000010
#define DGF_MTIMECMP      0x10000018
#define DGF_MTIME         0x10000020
#define DGF_CONSOLE       0x10000028
#define DGF_PERF          0x10000030
#define DGF_ORDER_BASE    0x10001000
#define DGF_ORDER_SIZE    0x1000

/* interrupt control bits */
#define DGF_INT_MEIP      0x1
#define DGF_INT_SEIP      0x2
#define DGF_INT_MSIP      0x4

/* main memory */
#define DGF_MAIN_BASE     0x80000000
#define DGF_MAIN_SIZE     0x10000000

/* exit codes of unexpected traps: base, plus cause, plus 0x100 for an interrupt */
#define DGF_FAIL_TRAP     0x400
#define DGF_FAIL_S_TRAP   0x600
#define DGF_FAIL_IRQ      0x100

/* trap record kept by the trap vectors */
#define DGF_TRAP_SAVE0    0
#define DGF_TRAP_SAVE1    8
#define DGF_TRAP_RESUME   16
#define DGF_TRAP_MCAUSE   24
#define DGF_TRAP_MEPC     32
#define DGF_TRAP_MTVAL    40
#define DGF_TRAP_MSTATUS  48
#define DGF_TRAP_MCOUNT   56
#define DGF_TRAP_ESCALATE 64
#define DGF_TRAP_SCAUSE   72
#define DGF_TRAP_SEPC     80
#define DGF_TRAP_STVAL    88
#define DGF_TRAP_SSTATUS  96
#define DGF_TRAP_SCOUNT   104
#define DGF_TRAP_SSAVE0   112
#define DGF_TRAP_SSAVE1   120
#define DGF_TRAP_SFAIL    128
#define DGF_TRAP_SIZE     136

/* mstatus fields */
#define MSTATUS_SIE       0x2
#define MSTATUS_MIE       0x8
#define MSTATUS_SPIE      0x20
#define MSTATUS_MPIE      0x80
#define MSTATUS_SPP       0x100
#define MSTATUS_MPP       0x1800
#define MSTATUS_FS        0x6000
#define MSTATUS_MPRV      0x20000
#define MSTATUS_SUM       0x40000
#define MSTATUS_MXR       0x80000

#define PRV_U             0
#define PRV_S             1
#define PRV_M             3

/* exception causes */
#define CAUSE_MISALIGNED_FETCH 0
#define CAUSE_FETCH_ACCESS     1
#define CAUSE_ILLEGAL          2
#define CAUSE_BREAKPOINT       3
#define CAUSE_MISALIGNED_LOAD  4
#define CAUSE_LOAD_ACCESS      5
#define CAUSE_MISALIGNED_STORE 6
#define CAUSE_STORE_ACCESS     7
#define CAUSE_ECALL_U          8
#define CAUSE_ECALL_S          9
#define CAUSE_ECALL_M          11
#define CAUSE_FETCH_PAGE       12
#define CAUSE_LOAD_PAGE        13
#define CAUSE_STORE_PAGE       15

/* interrupt causes, without the interrupt bit */
#define IRQ_S_SOFT        1
#define IRQ_M_SOFT        3
#define IRQ_S_TIMER       5
#define IRQ_M_TIMER       7
#define IRQ_S_EXT         9
#define IRQ_M_EXT         11

/* page table entries */
#define PTE_V             0x1
#define PTE_R             0x2
#define PTE_W             0x4
#define PTE_X             0x8
#define PTE_U             0x10
#define PTE_G             0x20
#define PTE_A             0x40
#define PTE_D             0x80

#define SATP_MODE_SV39    (8 << 60)
#define SATP_MODE_SV48    (9 << 60)

#ifdef __ASSEMBLER__

/* check number reported on failure */
#define TESTNUM s11

.macro CHECK number
  li TESTNUM, \number
.endm

.macro PASS
  li a0, 0
  j dgf_exit
.endm

.macro FAIL
  j dgf_fail
.endm

/* branch to dgf_fail unless the register holds the value; clobbers t6 */
.macro EXPECT reg, value
  li t6, \value
  bne \reg, t6, dgf_fail
.endm

/* the next trap returns to label in M-mode with interrupts disabled */
.macro EXPECT_TRAP label
  la t5, \label
  la t6, dgf_trap_area
  sd t5, DGF_TRAP_RESUME(t6)
.endm

/* load a field of the trap record into reg */
.macro TRAP_FIELD reg, field
  la \reg, dgf_trap_area
  ld \reg, \field(\reg)
.endm

/* fail unless the last M-mode trap had this cause; clobbers t5, t6 */
.macro EXPECT_MCAUSE cause
  TRAP_FIELD t5, DGF_TRAP_MCAUSE
  EXPECT t5, \cause
.endm

.macro EXPECT_MEPC label
  TRAP_FIELD t5, DGF_TRAP_MEPC
  la t6, \label
  bne t5, t6, dgf_fail
.endm

.macro EXPECT_SCAUSE cause
  TRAP_FIELD t5, DGF_TRAP_SCAUSE
  EXPECT t5, \cause
.endm

.macro EXPECT_SEPC label
  TRAP_FIELD t5, DGF_TRAP_SEPC
  la t6, \label
  bne t5, t6, dgf_fail
.endm

/* leave M-mode for mode at label */
.macro ENTER_MODE mode, label
  li t5, MSTATUS_MPP
  csrc mstatus, t5
  li t5, (\mode << 11)
  csrs mstatus, t5
  la t5, \label
  csrw mepc, t5
  mret
.endm

#else

#include <stdint.h>

#define DGF_REG64(address) (*(volatile uint64_t *)(uintptr_t)(address))

#define read_csr(name)                                   \
  ({                                                     \
    uint64_t value_;                                     \
    __asm__ volatile("csrr %0, " #name : "=r"(value_)); \
    value_;                                              \
  })

static inline uint64_t dgf_cycle(void) { return read_csr(mcycle); }

static inline uint64_t dgf_instret(void) { return read_csr(minstret); }

static inline void dgf_putc(char c) { DGF_REG64(DGF_CONSOLE) = (uint8_t)c; }

static inline void dgf_puts(const char *s) {
  while (*s) dgf_putc(*s++);
}

/* mcycle delta first, then minstret delta */
static inline void dgf_perf_report(uint64_t cycles, uint64_t instructions) {
  DGF_REG64(DGF_PERF) = cycles;
  DGF_REG64(DGF_PERF) = instructions;
}

#define DGF_PERF_EVENTS 6

typedef struct {
  uint64_t cycle;
  uint64_t instret;
  uint64_t events[DGF_PERF_EVENTS];
} dgf_mark_t;

/* A measurement puts its turn plus one in fromhost, and each turn counts its
   own six events over the same window. Zero, as in every other run, leaves
   the selectors alone, which Spike would not hold. Event numbers are those of
   mhpmevent. The first three turns and event 46 count every dispatch slot. */
#define DGF_PERF_TURNS 4

static inline void dgf_select_events(uint64_t turn) {
  static const uint8_t turns[DGF_PERF_TURNS][DGF_PERF_EVENTS] = {{30, 31, 32, 33, 47, 1},
                                                                 {34, 35, 36, 37, 38, 39},
                                                                 {40, 41, 42, 43, 44, 45},
                                                                 {46, 25, 16, 17, 7, 4}};
  const uint8_t *events = turns[turn % DGF_PERF_TURNS];
  __asm__ volatile(
      "csrw mhpmevent3, %0\n\tcsrw mhpmevent4, %1\n\tcsrw mhpmevent5, %2\n\t"
      "csrw mhpmevent6, %3\n\tcsrw mhpmevent7, %4\n\tcsrw mhpmevent8, %5"
      :
      : "r"((uint64_t)events[0]), "r"((uint64_t)events[1]), "r"((uint64_t)events[2]),
        "r"((uint64_t)events[3]), "r"((uint64_t)events[4]), "r"((uint64_t)events[5]));
  __asm__ volatile("csrw mcountinhibit, zero");
}

static inline void dgf_read_events(uint64_t *events) {
  __asm__ volatile("csrr %0, mhpmcounter3\n\tcsrr %1, mhpmcounter4\n\tcsrr %2, mhpmcounter5"
                   : "=r"(events[0]), "=r"(events[1]), "=r"(events[2])
                   :
                   : "memory");
  __asm__ volatile("csrr %0, mhpmcounter6\n\tcsrr %1, mhpmcounter7\n\tcsrr %2, mhpmcounter8"
                   : "=r"(events[3]), "=r"(events[4]), "=r"(events[5])
                   :
                   : "memory");
}

/* A measurement stops every counter in one write while it reads them, so the
   events cover exactly the cycles of mcycle and the slot events add up to four
   a cycle. */
static uint64_t dgf_turn;

static inline void dgf_freeze(void) {
  if (dgf_turn != 0) __asm__ volatile("csrw mcountinhibit, %0" : : "r"(~0ull) : "memory");
}

static inline void dgf_thaw(void) {
  if (dgf_turn != 0) __asm__ volatile("csrw mcountinhibit, zero" : : : "memory");
}

/* the first mark selects the events; counters are read outside the cycle window */
static inline dgf_mark_t dgf_mark(void) {
  dgf_mark_t mark;
  dgf_turn = DGF_REG64(DGF_FROMHOST);
  if (dgf_turn != 0 && read_csr(mhpmevent3) == 0) dgf_select_events(dgf_turn - 1);
  dgf_freeze();
  dgf_read_events(mark.events);
  __asm__ volatile("csrr %0, minstret\n\tcsrr %1, mcycle"
                   : "=r"(mark.instret), "=r"(mark.cycle)
                   :
                   : "memory");
  dgf_thaw();
  return mark;
}

/* the compiler must finish computing x here, inside the measured window */
#define DGF_KEEP(x) __asm__ volatile("" : "+r"(x) : : "memory")

/* then the six event counts, in the order of the turn */
static inline void dgf_perf_since(dgf_mark_t start) {
  dgf_mark_t end;
  dgf_freeze();
  __asm__ volatile("csrr %0, minstret\n\tcsrr %1, mcycle"
                   : "=r"(end.instret), "=r"(end.cycle)
                   :
                   : "memory");
  dgf_read_events(end.events);
  dgf_thaw();
  dgf_perf_report(end.cycle - start.cycle, end.instret - start.instret);
  for (int i = 0; i < DGF_PERF_EVENTS; i++) DGF_REG64(DGF_PERF) = end.events[i] - start.events[i];
}

void dgf_exit(uint64_t code) __attribute__((noreturn));

#endif

#endif
