// Array entry point into the NLU model for the accuracy check
#include <cstddef>
#include <cstdint>

#include "fm_nlu_model.h"

extern "C" void fm_nlu_batch(unsigned funct6, const uint32_t* operand, const uint32_t* scalar,
                             uint32_t* result, size_t count) {
  for (size_t i = 0; i < count; ++i) result[i] = fm_nlu_op(funct6, operand[i], scalar[i]);
}
