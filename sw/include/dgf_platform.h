#ifndef DGF_PLATFORM_H
#define DGF_PLATFORM_H

/* memory map, testbench defaults of the core parameters */
#define DGF_MAIN_BASE 0x80000000ULL
#define DGF_MAIN_SIZE 0x10000000ULL
#define DGF_MAIN1_BASE 0x0ULL
#define DGF_MAIN1_SIZE 0x0ULL
#define DGF_PADDR_BITS 40
#define DGF_RESET_VECTOR DGF_MAIN_BASE
#define DGF_LINE_BYTES 64
#define DGF_PAGE_BYTES 4096

/* testbench devices */
#define DGF_TOHOST 0x10000000ULL
#define DGF_FROMHOST 0x10000008ULL
#define DGF_IRQ_CTRL 0x10000010ULL
#define DGF_MTIMECMP 0x10000018ULL
#define DGF_MTIME 0x10000020ULL
#define DGF_CONSOLE 0x10000028ULL
#define DGF_PERF 0x10000030ULL
#define DGF_ORDER_BASE 0x10001000ULL
#define DGF_ORDER_SIZE 0x1000ULL

#define DGF_IRQ_CTRL_MEIP (1ULL << 0)
#define DGF_IRQ_CTRL_SEIP (1ULL << 1)
#define DGF_IRQ_CTRL_MSIP (1ULL << 2)

#define DGF_TOHOST_PASS 1ULL
#define DGF_TOHOST_FAIL(code) ((((unsigned long long)(code)) << 1) | 1ULL)

/* floating point */
#define CSR_FFLAGS 0x001
#define CSR_FRM 0x002
#define CSR_FCSR 0x003

/* unprivileged counters */
#define CSR_CYCLE 0xC00
#define CSR_TIME 0xC01
#define CSR_INSTRET 0xC02
#define CSR_HPMCOUNTER3 0xC03
#define CSR_HPMCOUNTER8 0xC08
#define CSR_HPMCOUNTER31 0xC1F

/* supervisor */
#define CSR_SSTATUS 0x100
#define CSR_SIE 0x104
#define CSR_STVEC 0x105
#define CSR_SCOUNTEREN 0x106
#define CSR_SENVCFG 0x10A
#define CSR_SSCRATCH 0x140
#define CSR_SEPC 0x141
#define CSR_SCAUSE 0x142
#define CSR_STVAL 0x143
#define CSR_SIP 0x144
#define CSR_SATP 0x180

/* machine information */
#define CSR_MVENDORID 0xF11
#define CSR_MARCHID 0xF12
#define CSR_MIMPID 0xF13
#define CSR_MHARTID 0xF14
#define CSR_MCONFIGPTR 0xF15

/* machine trap setup and handling */
#define CSR_MSTATUS 0x300
#define CSR_MISA 0x301
#define CSR_MEDELEG 0x302
#define CSR_MIDELEG 0x303
#define CSR_MIE 0x304
#define CSR_MTVEC 0x305
#define CSR_MCOUNTEREN 0x306
#define CSR_MENVCFG 0x30A
#define CSR_MCOUNTINHIBIT 0x320
#define CSR_MHPMEVENT3 0x323
#define CSR_MHPMEVENT8 0x328
#define CSR_MHPMEVENT31 0x33F
#define CSR_MSCRATCH 0x340
#define CSR_MEPC 0x341
#define CSR_MCAUSE 0x342
#define CSR_MTVAL 0x343
#define CSR_MIP 0x344

/* physical memory protection */
#define CSR_PMPCFG0 0x3A0
#define CSR_PMPCFG2 0x3A2
#define CSR_PMPADDR0 0x3B0
#define CSR_PMPADDR15 0x3BF
#define DGF_PMP_ENTRIES 16
#define DGF_PMP_GRAIN_BYTES 4096

/* machine counters */
#define CSR_MCYCLE 0xB00
#define CSR_MINSTRET 0xB02
#define CSR_MHPMCOUNTER3 0xB03
#define CSR_MHPMCOUNTER8 0xB08
#define CSR_MHPMCOUNTER31 0xB1F
#define DGF_HPM_COUNTERS 6

/* custom: bus error record */
#define CSR_MBUSERR 0x7C0
#define MBUSERR_VALID (1ULL << 63)
#define MBUSERR_KIND_SHIFT 60
#define MBUSERR_KIND_MASK (0x7ULL << MBUSERR_KIND_SHIFT)
#define MBUSERR_OVERFLOW (1ULL << 59)
#define MBUSERR_ADDR_MASK 0xFFFFFFFFFFULL
#define MBUSERR_KIND_WRITEBACK 1ULL
#define MBUSERR_KIND_UNCACHED_STORE 2ULL
#define MBUSERR_KIND_STORE_FILL 3ULL

/* mstatus fields */
#define MSTATUS_SIE (1ULL << 1)
#define MSTATUS_MIE (1ULL << 3)
#define MSTATUS_SPIE (1ULL << 5)
#define MSTATUS_MPIE (1ULL << 7)
#define MSTATUS_SPP (1ULL << 8)
#define MSTATUS_MPP_SHIFT 11
#define MSTATUS_MPP_MASK (3ULL << MSTATUS_MPP_SHIFT)
#define MSTATUS_FS_SHIFT 13
#define MSTATUS_FS_MASK (3ULL << MSTATUS_FS_SHIFT)
#define MSTATUS_MPRV (1ULL << 17)
#define MSTATUS_SUM (1ULL << 18)
#define MSTATUS_MXR (1ULL << 19)
#define MSTATUS_TVM (1ULL << 20)
#define MSTATUS_TW (1ULL << 21)
#define MSTATUS_TSR (1ULL << 22)
#define MSTATUS_SD (1ULL << 63)
#define PRV_U 0ULL
#define PRV_S 1ULL
#define PRV_M 3ULL

/* interrupt numbers, also bit positions in mip and mie */
#define IRQ_S_SOFT 1
#define IRQ_M_SOFT 3
#define IRQ_S_TIMER 5
#define IRQ_M_TIMER 7
#define IRQ_S_EXT 9
#define IRQ_M_EXT 11
#define IRQ_BUS_ERROR 16
#define MIP_BUSERR (1ULL << IRQ_BUS_ERROR)
#define MCAUSE_INTERRUPT (1ULL << 63)

/* exception causes */
#define CAUSE_MISALIGNED_FETCH 0
#define CAUSE_FETCH_ACCESS 1
#define CAUSE_ILLEGAL_INSTRUCTION 2
#define CAUSE_BREAKPOINT 3
#define CAUSE_MISALIGNED_LOAD 4
#define CAUSE_LOAD_ACCESS 5
#define CAUSE_MISALIGNED_STORE 6
#define CAUSE_STORE_ACCESS 7
#define CAUSE_USER_ECALL 8
#define CAUSE_SUPERVISOR_ECALL 9
#define CAUSE_MACHINE_ECALL 11
#define CAUSE_FETCH_PAGE_FAULT 12
#define CAUSE_LOAD_PAGE_FAULT 13
#define CAUSE_STORE_PAGE_FAULT 15

/* menvcfg */
#define MENVCFG_ADUE (1ULL << 61)

/* satp */
#define SATP_MODE_SHIFT 60
#define SATP_MODE_BARE 0ULL
#define SATP_MODE_SV39 8ULL
#define SATP_MODE_SV48 9ULL
#define SATP_PPN_MASK 0xFFFFFFFULL

/* pmpcfg fields, one byte per entry */
#define PMP_R 0x01
#define PMP_W 0x02
#define PMP_X 0x04
#define PMP_A_OFF 0x00
#define PMP_A_TOR 0x08
#define PMP_A_NAPOT 0x18
#define PMP_L 0x80

/* mhpmevent selectors */
#define HPM_EVENT_NONE 0
#define HPM_EVENT_BRANCH_MISPREDICT 1
#define HPM_EVENT_ICACHE_MISS 2
#define HPM_EVENT_ITLB_MISS 3
#define HPM_EVENT_DCACHE_MISS 4
#define HPM_EVENT_DTLB_MISS 5
#define HPM_EVENT_L2_MISS 6
#define HPM_EVENT_LOAD_REPLAY 7
#define HPM_EVENT_DISPATCH_STALL 8
#define HPM_EVENT_FETCH_STALL 9

#endif
