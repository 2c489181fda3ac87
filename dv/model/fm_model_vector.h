// Vector instructions of one hart: RVV integer subset and custom-0
#ifndef FM_MODEL_VECTOR_H
#define FM_MODEL_VECTOR_H

#include <cstdint>

#include "fm_model_system.h"

namespace fm {

class VectorUnit {
 public:
  explicit VectorUnit(Hart &hart);

  void execute(uint32_t insn, fm_commit_t &commit);

 private:
  // Configuration
  void set_config(uint32_t insn, fm_commit_t &commit);
  unsigned sew() const;
  unsigned lmul() const;
  uint32_t vlmax(unsigned sew_bits, unsigned lmul_value) const;

  // Element access, sizes in bits
  uint32_t element(unsigned reg, uint32_t index, unsigned width) const;
  void set_element(unsigned reg, uint32_t index, unsigned width, uint32_t value);
  bool mask_bit(unsigned reg, uint32_t index) const;
  void set_mask_bit(unsigned reg, uint32_t index, bool value);
  bool active(uint32_t index, bool vm) const;
  void record(unsigned first, unsigned count, fm_commit_t &commit);

  // Instruction groups
  void memory(uint32_t insn, fm_commit_t &commit);
  void arithmetic(uint32_t insn, fm_commit_t &commit);
  void integer_op(uint32_t insn, fm_commit_t &commit);
  void multiply_op(uint32_t insn, fm_commit_t &commit);
  void reduction(uint32_t insn, fm_commit_t &commit);
  void mask_logic(uint32_t insn, fm_commit_t &commit);
  void scalar_move(uint32_t insn, fm_commit_t &commit);
  void custom(uint32_t insn, fm_commit_t &commit);
  void fp_reduction(uint32_t insn, fm_commit_t &commit);

  void require(bool condition) const;
  void require_aligned(unsigned reg, unsigned group) const;
  void require_no_v0_overlap(unsigned vd, bool vm) const;

  Hart &hart_;
  unsigned vlenb_;
  uint32_t insn_ = 0;
};

// Element semantics of the custom-0 requantize instruction
int32_t requantize(int32_t value, uint32_t control);

}  // namespace fm

#endif
