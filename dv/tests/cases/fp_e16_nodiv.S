// fp_e16 without vfdiv, vfrdiv and vfsqrt.
#define NO_DIVIDES
#include "fp_e16.S"
