#include "dgf_test.h"

#define BODIES 16
#define SOFTENING 0x1p-6

typedef struct {
  double x;
  double y;
  double z;
  double mass;
} body_t;

static body_t body[BODIES];
static double acceleration[BODIES][3];
static double distance_squared[BODIES][BODIES];
static double distance[BODIES][BODIES];
static double strength[BODIES][BODIES];

static double uniform(uint64_t *seed) {
  *seed = *seed * 6364136223846793005ull + 1442695040888963407ull;
  return (double)(*seed >> 11) * 0x1p-53;
}

static void fill(uint64_t seed) {
  for (int i = 0; i < BODIES; i++) {
    body[i].x = uniform(&seed) * 8.0 - 4.0;
    body[i].y = uniform(&seed) * 8.0 - 4.0;
    body[i].z = uniform(&seed) * 8.0 - 4.0;
    body[i].mass = uniform(&seed) + 0.5;
  }
}

/* the builtin would call sqrt for errno on a negative operand */
static inline double square_root(double value) {
  double root;
  __asm__("fsqrt.d %0, %1" : "=f"(root) : "f"(value));
  return root;
}

__attribute__((noinline)) static void accelerate(void) {
  for (int i = 0; i < BODIES; i++) {
    double ax = 0.0;
    double ay = 0.0;
    double az = 0.0;
    for (int j = 0; j < BODIES; j++) {
      if (j == i) continue;
      double dx = body[j].x - body[i].x;
      double dy = body[j].y - body[i].y;
      double dz = body[j].z - body[i].z;
      double square = dx * dx + dy * dy + dz * dz + SOFTENING;
      double root = square_root(square);
      double scale = body[j].mass / (square * root);
      distance_squared[i][j] = square;
      distance[i][j] = root;
      strength[i][j] = scale;
      ax += dx * scale;
      ay += dy * scale;
      az += dz * scale;
    }
    acceleration[i][0] = ax;
    acceleration[i][1] = ay;
    acceleration[i][2] = az;
  }
}

static double neighbour(double value, int step) {
  uint64_t bits;
  __builtin_memcpy(&bits, &value, sizeof(bits));
  bits += step;
  __builtin_memcpy(&value, &bits, sizeof(bits));
  return value;
}

/*
 * With fma the residual s - r * r is exact, and r is the rounded root exactly
 * when the residual lies in (-r * down, r * up], with down and up the gaps to
 * the neighbouring doubles.
 */
static int root_rounded(double square, double root) {
  if (!(root > 0.0)) return 0;
  double down = root - neighbour(root, -1);
  double up = neighbour(root, 1) - root;
  double residual = __builtin_fma(-root, root, square);
  return residual > -root * down && residual <= root * up;
}

/* for positive operands, the residual n - q * d is exact and a tie cannot occur */
static int quotient_rounded(double numerator, double denominator, double quotient) {
  if (!(quotient > 0.0)) return 0;
  double down = quotient - neighbour(quotient, -1);
  double up = neighbour(quotient, 1) - quotient;
  double residual = __builtin_fma(-quotient, denominator, numerator);
  return residual > -denominator * down / 2 && residual < denominator * up / 2;
}

static double magnitude(double value) { return value < 0.0 ? -value : value; }

static int check(void) {
  for (int i = 0; i < BODIES; i++)
    for (int j = 0; j < BODIES; j++) {
      if (j == i) continue;
      /* negating the difference is exact, so the pair must agree bit for bit */
      if (distance_squared[i][j] != distance_squared[j][i]) return 1;
      if (distance[i][j] != distance[j][i]) return 2;
      if (!root_rounded(distance_squared[i][j], distance[i][j])) return 3;
      double denominator = distance_squared[i][j] * distance[i][j];
      if (!quotient_rounded(body[j].mass, denominator, strength[i][j])) return 4;
    }

  /*
   * Forces are equal and opposite, so the total momentum change vanishes up
   * to rounding. The bound, 2^-44 of the summed magnitudes, is about thirty
   * times the rounding error of these sums.
   */
  for (int axis = 0; axis < 3; axis++) {
    double total = 0.0;
    double bound = 0.0;
    for (int i = 0; i < BODIES; i++) {
      total += body[i].mass * acceleration[i][axis];
      for (int j = 0; j < BODIES; j++) {
        if (j == i) continue;
        double difference = axis == 0   ? body[j].x - body[i].x
                            : axis == 1 ? body[j].y - body[i].y
                                        : body[j].z - body[i].z;
        bound += body[i].mass * magnitude(difference) * strength[i][j];
      }
    }
    if (!(bound > 0.0)) return 5;
    if (magnitude(total) > bound * 0x1p-44) return 6;
  }
  return 0;
}

int main(void) {
  fill(21);
  accelerate();
  int failure = check();
  if (failure) return failure;

  fill(22);
  dgf_mark_t start = dgf_mark();
  accelerate();
  double first = acceleration[0][0];
  DGF_KEEP(first);
  dgf_perf_since(start);
  failure = check();
  if (failure) return 6 + failure;
  return 0;
}
