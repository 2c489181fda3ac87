// Standalone runner: loads a program, runs it to the test end and prints the commit log
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "fm_model.h"

namespace {

struct InterruptEvent {
  unsigned hart;
  unsigned bit;
  uint64_t step;
  int level;
};

void usage() {
  std::fprintf(stderr,
               "usage: fm_model_run [options] program.elf\n"
               "  --build large|small     build configuration (large)\n"
               "  --cores N               harts started from the boot address (1)\n"
               "  --log FILE              commit log file (standard output)\n"
               "  --max-steps N           step limit over all harts (20000000)\n"
               "  --irq H:B:S:L           set mip bit B of hart H to level L at step S\n"
               "  --dma-deferred          retire DMA descriptors only when every hart waits\n"
               "  --error-range BASE:SIZE accesses to the range get an error response\n");
}

bool parse_irq(const char *text, InterruptEvent &event) {
  unsigned long long step = 0;
  if (std::sscanf(text, "%u:%u:%llu:%d", &event.hart, &event.bit, &step, &event.level) != 4) return false;
  event.step = step;
  return true;
}

}  // namespace

int main(int argc, char **argv) {
  fm_build_t build = FM_BUILD_LARGE;
  unsigned cores = 1;
  const char *log_path = nullptr;
  const char *program = nullptr;
  uint64_t max_steps = 20000000;
  bool dma_deferred = false;
  std::vector<InterruptEvent> interrupts;
  std::vector<std::pair<uint32_t, uint32_t>> error_ranges;

  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    const bool has_value = i + 1 < argc;
    if (arg == "--build" && has_value) {
      const std::string value = argv[++i];
      if (value == "small") {
        build = FM_BUILD_SMALL;
      } else if (value != "large") {
        usage();
        return 2;
      }
    } else if (arg == "--cores" && has_value) {
      cores = static_cast<unsigned>(std::strtoul(argv[++i], nullptr, 0));
    } else if (arg == "--log" && has_value) {
      log_path = argv[++i];
    } else if (arg == "--max-steps" && has_value) {
      max_steps = std::strtoull(argv[++i], nullptr, 0);
    } else if (arg == "--irq" && has_value) {
      InterruptEvent event{};
      if (!parse_irq(argv[++i], event)) {
        usage();
        return 2;
      }
      interrupts.push_back(event);
    } else if (arg == "--error-range" && has_value) {
      char *end = nullptr;
      const uint32_t base = static_cast<uint32_t>(std::strtoul(argv[++i], &end, 0));
      if (!end || *end != ':') {
        usage();
        return 2;
      }
      error_ranges.emplace_back(base, static_cast<uint32_t>(std::strtoul(end + 1, nullptr, 0)));
    } else if (arg == "--dma-deferred") {
      dma_deferred = true;
    } else if (!arg.empty() && arg[0] != '-' && !program) {
      program = argv[i];
    } else {
      usage();
      return 2;
    }
  }
  if (!program) {
    usage();
    return 2;
  }

  fm_model_config_t config;
  fm_model_default_config(build, &config);
  config.dma_immediate = dma_deferred ? 0 : 1;
  fm_model_t *model = fm_model_create(&config);
  uint32_t entry = 0;
  if (fm_model_load_elf(model, program, &entry) != 0) return 2;
  for (const auto &range : error_ranges) fm_model_add_error_range(model, range.first, range.second);

  FILE *log = stdout;
  if (log_path) {
    log = std::fopen(log_path, "w");
    if (!log) {
      std::fprintf(stderr, "fm_model_run: cannot write %s\n", log_path);
      return 2;
    }
  }

  const unsigned harts = fm_model_hart_count(model);
  if (cores == 0 || cores > harts) {
    std::fprintf(stderr, "fm_model_run: --cores must be 1 to %u\n", harts);
    return 2;
  }
  for (unsigned h = 0; h < cores; ++h) {
    fm_model_reset_hart(model, h, entry);
    fm_model_set_fetch_enable(model, h, 1);
  }

  // Round-robin over the started harts, one instruction each
  fm_commit_t commit;
  std::vector<char> text(1 << 16);
  uint64_t steps = 0;
  unsigned idle_rounds = 0;
  int result = 1;
  const char *reason = "step limit reached";
  while (steps < max_steps) {
    for (const InterruptEvent &event : interrupts) {
      if (event.step == steps) fm_model_set_interrupt(model, event.hart, event.bit, event.level);
    }
    bool progress = false;
    for (unsigned h = 0; h < cores; ++h) {
      const fm_step_status_t status = fm_model_step(model, h, &commit);
      if (status == FM_STEP_STALLED || status == FM_STEP_HALTED) continue;
      progress = true;
      fm_model_format_commit(model, &commit, text.data(), text.size());
      std::fprintf(log, "%s\n", text.data());
      uint32_t exit_code = 0;
      if (fm_model_finished(model, &exit_code)) break;
    }
    ++steps;

    uint32_t exit_code = 0;
    if (fm_model_finished(model, &exit_code)) {
      result = exit_code == 0 ? 0 : 1;
      reason = nullptr;
      std::fprintf(stderr, "fm_model_run: %s finished with code %u after %llu steps\n", program, exit_code,
                   static_cast<unsigned long long>(steps));
      break;
    }

    // Every hart waits: retire DMA work, then let pending interrupt events fire
    if (!progress) {
      bool retired = false;
      for (unsigned c = 0; c < config.clusters; ++c) {
        if (fm_model_dma_pending(model, c) > 0) retired = fm_model_dma_retire(model, c, -1) == 0 || retired;
      }
      bool future_interrupt = false;
      for (const InterruptEvent &event : interrupts) future_interrupt = future_interrupt || event.step >= steps;
      if (!retired && !future_interrupt && ++idle_rounds > 16) {
        reason = "every hart is waiting with nothing left to wake it";
        break;
      }
    } else {
      idle_rounds = 0;
    }
  }

  if (reason) std::fprintf(stderr, "fm_model_run: %s: %s\n", program, reason);
  if (log != stdout) std::fclose(log);
  fm_model_destroy(model);
  return result;
}
