// The store stream of store_fma_stream without the FMAs beside it.
#define STORES_ALONE
#include "store_fma_stream.S"
