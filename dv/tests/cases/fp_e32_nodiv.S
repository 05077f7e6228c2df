// fp_e32 without vfdiv, vfrdiv and vfsqrt.
#define NO_DIVIDES
#include "fp_e32.S"
