// fp_e64 without vfdiv, vfrdiv and vfsqrt.
#define NO_DIVIDES
#include "fp_e64.S"
