#ifndef DGF_REF_FP_H
#define DGF_REF_FP_H

#include <stdint.h>

/* rounding modes as encoded in frm */
enum { RM_RNE = 0, RM_RTZ = 1, RM_RDN = 2, RM_RUP = 3, RM_RMM = 4 };

/* accrued flags as in fflags */
#define FF_NX 0x01
#define FF_UF 0x02
#define FF_OF 0x04
#define FF_DZ 0x08
#define FF_NV 0x10

/* dbl selects binary64, otherwise binary32 in the low 32 bits */
uint64_t fp_add(int dbl, uint64_t a, uint64_t b, int rm, int *flags);
uint64_t fp_sub(int dbl, uint64_t a, uint64_t b, int rm, int *flags);
uint64_t fp_mul(int dbl, uint64_t a, uint64_t b, int rm, int *flags);
uint64_t fp_div(int dbl, uint64_t a, uint64_t b, int rm, int *flags);
uint64_t fp_sqrt(int dbl, uint64_t a, int rm, int *flags);
uint64_t fp_fma(int dbl, uint64_t a, uint64_t b, uint64_t c, int rm,
                int *flags);
uint64_t fp_min(int dbl, uint64_t a, uint64_t b, int *flags);
uint64_t fp_max(int dbl, uint64_t a, uint64_t b, int *flags);
int fp_eq(int dbl, uint64_t a, uint64_t b, int *flags);
int fp_lt(int dbl, uint64_t a, uint64_t b, int *flags);
int fp_le(int dbl, uint64_t a, uint64_t b, int *flags);
uint64_t fp_class(int dbl, uint64_t a);
/* to integer: wide selects 64-bit, sign selects signed; result sign-extended */
uint64_t fp_to_int(int dbl, uint64_t a, int wide, int sign, int rm,
                   int *flags);
uint64_t fp_from_int(int dbl, uint64_t v, int wide, int sign, int rm,
                     int *flags);
uint64_t fp_d_to_s(uint64_t a, int rm, int *flags);
uint64_t fp_s_to_d(uint64_t a, int *flags);

#endif
