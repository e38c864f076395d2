/* =============================================================================
 * svdpi.h : DPI-C bit vector type for standalone model builds
 * ============================================================================= */

#ifndef DNB_SVDPI_STANDALONE_H
#define DNB_SVDPI_STANDALONE_H

#ifndef DNB_PLACE_STANDALONE
#error "this header stands in for the simulator's svdpi.h in standalone builds only"
#endif

#include <stdint.h>

typedef uint32_t svBitVecVal;

#endif
