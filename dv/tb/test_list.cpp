// Top-level test list

#include "test_list.h"

#include <fstream>
#include <set>
#include <sstream>

namespace tb {

namespace {

const std::set<std::string> kKnownOptions = {
    "max_cycles",  "ready",          "resolve_max",     "retire",          "first_cycle",
    "axi_error",   "axi_latency_max", "axi_gap",        "interleave",      "walk_latency_max",
    "regs",        "reg_percent",    "reset_at",        "cut_threads",     "cut_period",
    "hazard_redirect", "min_ipc",    "min_pred_use",    "max_latency",     "max_pd_cost",
    "max_fetch_wait", "min_hazard_redirects", "min_fence_fills", "min_longest_streams",
    "min_pred_cycles", "min_early_ends", "min_crowded_redirects", "min_full_queue_restarts",
    "restart_threads", "restart_period", "restart_stop", "min_restarts", "min_limit_closes",
    "min_walks", "min_page_sizes", "min_shared_walks", "min_faults", "min_fences", "min_sfence_kinds", "min_traps",
    "min_privileged_slots", "cut_picked", "min_picked_kills", "min_empty_slots",
    "policy_check", "policy_writes", "min_policy_switches", "min_policy_picks", "aging_limit", "min_urgent_picks", "icount_high",
    "min_urgent_over_restarts", "min_fetching_stops", "starve_thread", "starve_by", "starve_pause",
    "min_backend_over_urgent", "min_insistent_picks", "cut_urgent",
    "min_512g_fences",

    "pred_taken_rule", "fetch_room_rule", "min_room_one_pairs", "min_jumps_before_end", "min_taken_ends_closed",
    "min_fill_wait_jumps", "max_fill_wait_cost", "min_straddle_faults", "min_fault_stop_jumps",
    "disable_threads", "disable_period", "disable_cycles", "min_disabled_predecodes", "min_same_bank_pairs",

    "ready_period", "ready_width", "ready_threads", "ready_from", "ready_cycles", "max_transfer_wait",
    "ready_period0", "ready_period1", "ready_period2", "ready_period3", "ready_phase0", "ready_phase1",
    "ready_phase2", "ready_phase3", "ready_held_low", "ready_drawn", "ready_period_min", "ready_period_max",
    "judge_bounds", "stall_thread", "stall_first", "stall_gap", "stall_second", "stall_slow", "stall_period",
    "stall_phase", "stall_turns", "stall_min", "stall_max", "min_other_slots"};

}  // namespace

double TestCase::number(const std::string& key, double fallback) const {
  auto found = options.find(key);
  return found == options.end() ? fallback : std::stod(found->second);
}

bool TestCase::flag(const std::string& key, bool fallback) const {
  auto found = options.find(key);
  return found == options.end() ? fallback : found->second != "0";
}

void check_minimum(Checker& checker, const TestCase& test, const char* option, uint64_t count,
                   const std::string& what) {
  if (!test.options.count(option)) {
    return;
  }
  uint64_t need = static_cast<uint64_t>(test.number(option, 1));
  checker.check(count >= need, "%llu %s, expected at least %llu", static_cast<unsigned long long>(count),
                what.c_str(), static_cast<unsigned long long>(need));
}

bool parse_test_line(const std::string& line, TestCase& test, std::string& error) {
  std::istringstream words(line);
  std::string seed;
  test = TestCase();
  if (!(words >> test.name >> seed)) {
    error = "expected a name and a seed";
    return false;
  }

  // Read the seeds, a comma-separated list
  std::istringstream seed_list(seed);
  std::string one;
  while (std::getline(seed_list, one, ',')) {
    size_t used = 0;
    try {
      test.seeds.push_back(std::stoull(one, &used, 0));
    } catch (...) {
      used = 0;
    }
    if (used == 0 || used != one.size()) {
      error = "bad seed list " + seed;
      return false;
    }
  }
  if (test.seeds.empty() || seed.back() == ',') {
    error = "bad seed list " + seed;
    return false;
  }
  test.seed = test.seeds.front();

  for (unsigned thread = 0; thread < kThreads; ++thread) {
    if (!(words >> test.programs[thread])) {
      error = "expected " + std::to_string(kThreads) + " programs";
      return false;
    }
  }
  std::string option;
  while (words >> option) {
    size_t equals = option.find('=');
    if (equals == std::string::npos || !kKnownOptions.count(option.substr(0, equals))) {
      error = "unknown option " + option;
      return false;
    }
    std::string value = option.substr(equals + 1);
    try {
      std::stod(value);
    } catch (...) {
      error = "option " + option + " is not a number";
      return false;
    }
    test.options[option.substr(0, equals)] = value;
  }
  return true;
}

bool read_test_list(const std::string& path, std::vector<TestCase>& tests, std::string& error) {
  std::ifstream input(path);
  if (!input) {
    error = "cannot open " + path;
    return false;
  }
  std::string line;
  unsigned number = 0;
  while (std::getline(input, line)) {
    ++number;
    std::string text = line.substr(0, line.find('#'));
    if (text.find_first_not_of(" \t\r") == std::string::npos) {
      continue;
    }
    TestCase test;
    if (!parse_test_line(text, test, error)) {
      error = path + ":" + std::to_string(number) + ": " + error;
      return false;
    }
    tests.push_back(test);
  }
  return true;
}

}  // namespace tb
