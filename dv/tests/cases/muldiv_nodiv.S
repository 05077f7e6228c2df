// muldiv_ops without the integer divides and remainders.
#define NO_DIVIDES
#include "muldiv_ops.S"
