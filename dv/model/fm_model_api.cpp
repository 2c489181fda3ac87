// C interface over the block model
#include <cstdio>
#include <cstring>
#include <string>

#include "fm_model.h"
#include "fm_model_elf.h"
#include "fm_model_system.h"

struct fm_model {
  explicit fm_model(const fm_model_config_t &config) : system(config) {}
  fm::System system;
};

extern "C" {

void fm_model_default_config(fm_build_t build, fm_model_config_t *config) {
  std::memset(config, 0, sizeof(*config));
  if (build == FM_BUILD_SMALL) {
    config->clusters = 2;
    config->cores_per_cluster = 2;
    config->vlen = 128;
    config->tcdm_bytes = 32 * 1024;
    config->tcdm_banks = 16;
    config->l2_bytes = 128 * 1024;
  } else {
    config->clusters = 4;
    config->cores_per_cluster = 4;
    config->vlen = 256;
    config->tcdm_bytes = 128 * 1024;
    config->tcdm_banks = 32;
    config->l2_bytes = 512 * 1024;
  }
  config->boot_address = fm::kDramBase;
  config->dma_immediate = 1;
}

fm_model_t *fm_model_create(const fm_model_config_t *config) {
  if (config->vlen != 128 && config->vlen != 256) return nullptr;
  return new fm_model(*config);
}

void fm_model_destroy(fm_model_t *model) { delete model; }

int fm_model_load_elf(fm_model_t *model, const char *path, uint32_t *entry) {
  fm::ElfImage image;
  std::string error;
  if (!image.read(path, error)) {
    std::fprintf(stderr, "fm_model: %s\n", error.c_str());
    return -1;
  }
  for (const auto &segment : image.segments) {
    if (!model->system.write_raw(segment.address, segment.data.data(), segment.data.size())) {
      std::fprintf(stderr, "fm_model: %s: segment at 0x%08x is outside memory\n", path, segment.address);
      return -1;
    }
  }
  if (entry) *entry = image.entry;
  return 0;
}

int fm_model_read_memory(fm_model_t *model, uint32_t address, void *data, size_t length) {
  return model->system.read_raw(address, static_cast<uint8_t *>(data), length) ? 0 : -1;
}

int fm_model_write_memory(fm_model_t *model, uint32_t address, const void *data, size_t length) {
  return model->system.write_raw(address, static_cast<const uint8_t *>(data), length) ? 0 : -1;
}

int fm_model_take_unwritten_read(fm_model_t *model, fm_unwritten_read_t *read) {
  auto &queue = model->system.unwritten_reads;
  if (queue.empty()) return 0;
  *read = queue.front();
  queue.pop_front();
  return 1;
}

void fm_model_mark_written(fm_model_t *model, uint32_t address, size_t length) {
  model->system.mark_written(address, length);
}

int fm_model_add_error_range(fm_model_t *model, uint32_t base, uint32_t size) {
  if (size == 0) return -1;
  model->system.add_error_range(base, size);
  return 0;
}

int fm_model_add_race_range(fm_model_t *model, uint32_t base, uint32_t size) {
  if (size == 0) return -1;
  model->system.add_race_range(base, size);
  return 0;
}

unsigned fm_model_hart_count(const fm_model_t *model) {
  return static_cast<unsigned>(model->system.harts.size());
}

void fm_model_reset_hart(fm_model_t *model, unsigned hart, uint32_t pc) {
  if (hart < model->system.harts.size()) model->system.harts[hart]->reset(pc);
}

void fm_model_set_fetch_enable(fm_model_t *model, unsigned hart, int enable) {
  if (hart < model->system.harts.size()) model->system.harts[hart]->fetch_enable = enable != 0;
}

fm_step_status_t fm_model_step(fm_model_t *model, unsigned hart, fm_commit_t *commit) {
  if (hart >= model->system.harts.size()) {
    commit->status = FM_STEP_HALTED;
    return commit->status;
  }
  return model->system.harts[hart]->step(*commit);
}

uint32_t fm_model_read_xreg(const fm_model_t *model, unsigned hart, unsigned index) {
  return model->system.harts.at(hart)->xreg(index);
}

void fm_model_write_xreg(fm_model_t *model, unsigned hart, unsigned index, uint32_t value) {
  if (hart < model->system.harts.size()) model->system.harts[hart]->force_x(index, value);
}

uint32_t fm_model_read_pc(const fm_model_t *model, unsigned hart) { return model->system.harts.at(hart)->pc(); }

int fm_model_read_csr(fm_model_t *model, unsigned hart, unsigned csr, uint32_t *value) {
  return model->system.harts.at(hart)->csr_read(csr, *value) ? 0 : -1;
}

void fm_model_hold_interrupts(fm_model_t *model, unsigned hart, int hold) {
  if (hart < model->system.harts.size()) model->system.harts[hart]->hold_interrupts = hold != 0;
}

void fm_model_set_timed_value(fm_model_t *model, unsigned hart, uint32_t value) {
  if (hart < model->system.harts.size()) model->system.harts[hart]->set_timed_value(value);
}

void fm_model_set_interrupt(fm_model_t *model, unsigned hart, unsigned bit, int level) {
  if (hart < model->system.harts.size()) model->system.harts[hart]->set_interrupt(bit, level != 0);
}

int fm_model_apb_read(fm_model_t *model, uint32_t offset, uint32_t *value) {
  return model->system.apb_read(offset, *value) ? 0 : 1;
}

int fm_model_apb_write(fm_model_t *model, uint32_t offset, uint32_t value) {
  return model->system.apb_write(offset, value) ? 0 : 1;
}

uint32_t fm_model_irq_lines(const fm_model_t *model) {
  uint32_t lines = 0;
  for (unsigned c = 0; c < model->system.clusters.size(); ++c) {
    const fm::Cluster &cluster = model->system.clusters[c];
    if (cluster.irq_status & cluster.irq_mask) lines |= 1u << c;
  }
  return lines;
}

int fm_model_dma_retire(fm_model_t *model, unsigned cluster, int id) {
  return model->system.dma_retire(cluster, id) ? 0 : -1;
}

unsigned fm_model_dma_pending(const fm_model_t *model, unsigned cluster) {
  if (cluster >= model->system.clusters.size()) return 0;
  return static_cast<unsigned>(model->system.clusters[cluster].queue.size());
}

int fm_model_finished(const fm_model_t *model, uint32_t *exit_code) {
  if (exit_code) *exit_code = model->system.exit_code;
  return model->system.finished ? 1 : 0;
}

size_t fm_model_format_commit(const fm_model_t *model, const fm_commit_t *commit, char *text, size_t capacity) {
  std::string line;
  char field[96];
  const unsigned vlen_words = model->system.config.vlen / 32;

  std::snprintf(field, sizeof(field), "%u %u 0x%08x", commit->hart, commit->priv, commit->pc);
  line += field;
  if (commit->status == FM_STEP_INTERRUPT) {
    std::snprintf(field, sizeof(field), " interrupt 0x%08x", commit->cause);
    line += field;
  } else {
    if (commit->insn_length == 2) {
      std::snprintf(field, sizeof(field), " (0x%04x)", commit->insn);
    } else {
      std::snprintf(field, sizeof(field), " (0x%08x)", commit->insn);
    }
    line += field;
    if (commit->rd > 0) {
      std::snprintf(field, sizeof(field), " x%d 0x%08x", commit->rd, commit->rd_value);
      line += field;
    }
    for (uint32_t i = 0; i < commit->vreg_count; ++i) {
      std::snprintf(field, sizeof(field), " v%u 0x", commit->vreg_index[i]);
      line += field;
      for (unsigned w = vlen_words; w-- > 0;) {
        std::snprintf(field, sizeof(field), "%08x", commit->vreg_data[i][w]);
        line += field;
      }
    }
    for (uint32_t i = 0; i < commit->store_count; ++i) {
      const fm_store_t &store = commit->stores[i];
      std::snprintf(field, sizeof(field), " mem 0x%08x 0x%0*x", store.address, static_cast<int>(store.size * 2),
                    store.data);
      line += field;
    }
    if (commit->status == FM_STEP_TRAP) {
      std::snprintf(field, sizeof(field), " trap 0x%08x 0x%08x", commit->cause, commit->tval);
      line += field;
    }
  }
  if (capacity > 0) {
    const size_t length = line.size() < capacity - 1 ? line.size() : capacity - 1;
    std::memcpy(text, line.data(), length);
    text[length] = '\0';
  }
  return line.size();
}

}  // extern "C"
