// Array entry points into the floating-point model for the SoftFloat check
#include <cstddef>
#include <cstdint>

#include "fm_fp_model.h"

extern "C" void fm_fp_batch(unsigned funct6, unsigned cvt, const uint32_t* vs2, const uint32_t* op1,
                            const uint32_t* vd, uint32_t* result, size_t count) {
  for (size_t i = 0; i < count; ++i) result[i] = fm_fp_element(funct6, cvt, vs2[i], op1[i], vd[i]);
}

// The reduction helpers, by name: 0 add, 1 max, 2 min
extern "C" void fm_fp_batch_pair(unsigned which, const uint32_t* a, const uint32_t* b, uint32_t* result,
                                 size_t count) {
  for (size_t i = 0; i < count; ++i) {
    switch (which) {
      case 0:
        result[i] = fm_fp_add(a[i], b[i]);
        break;
      case 1:
        result[i] = fm_fp_max(a[i], b[i]);
        break;
      default:
        result[i] = fm_fp_min(a[i], b[i]);
        break;
    }
  }
}
