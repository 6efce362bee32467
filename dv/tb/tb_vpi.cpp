#include <cstring>

#include "tb.h"

namespace {

const char *kOutputPrefixes[] = {"imem_req_", "dmem_req_", "dev_req_", "ret_", "sig_", "ckpt_tap", "ckpt_hold", "stat_"};

std::string text(vpiHandle handle, int property) {
  const char *value = vpi_get_str(property, handle);
  std::string result = value ? value : "";
  if (property == vpiFullName && result.compare(0, 4, "TOP.") == 0) result.erase(0, 4);
  return result;
}

std::string leaf_of(const std::string &full) {
  size_t dot = full.rfind('.');
  return dot == std::string::npos ? full : full.substr(dot + 1);
}

bool is_output_name(const std::string &leaf) {
  for (const char *prefix : kOutputPrefixes)
    if (leaf.compare(0, strlen(prefix), prefix) == 0) return true;
  return false;
}

}  // namespace

void CoreProbes::walk(vpiHandle module, int core, const std::string &prefix) {
  static const int kinds[] = {vpiReg, vpiNet, vpiMemory};
  for (int kind : kinds) {
    vpiHandle it = vpi_iterate(kind, module);
    if (!it) continue;
    while (vpiHandle var = vpi_scan(it)) {
      std::string full = text(var, vpiFullName);
      int type = vpi_get(vpiType, var);
      if (kind == vpiMemory || type == vpiMemory || type == vpiRegArray) {
        vpiHandle words = vpi_iterate(vpiReg, var);
        if (!words) words = vpi_iterate(vpiMemoryWord, var);
        if (!words) continue;
        while (vpiHandle word = vpi_scan(words)) {
          Probe probe{word, text(word, vpiFullName), vpi_get(vpiSize, word)};
          if (!by_name_[core].count(probe.name)) {
            by_name_[core][probe.name] = probe;
            state[core].push_back(probe);
          }
        }
        continue;
      }
      Probe probe{var, full, vpi_get(vpiSize, var)};
      if (by_name_[core].count(full) || probe.width <= 0 || type == vpiParameter || type == vpiConstant) continue;
      by_name_[core][full] = probe;
      state[core].push_back(probe);
      if (full.size() > prefix.size() && full.compare(0, prefix.size(), prefix) == 0 &&
          full.find('.', prefix.size() + 1) == std::string::npos) {
        int direction = vpi_get(vpiDirection, var);
        if (direction == vpiInput) inputs_[core].insert(full);
        if (direction == vpiOutput)
          outputs[core].push_back(probe);
        else if (is_output_name(leaf_of(full)))
          named_outputs_[core].push_back(probe);
      }
    }
  }
  // bound checkers are not core state
  vpiHandle children = vpi_iterate(vpiModule, module);
  if (!children) return;
  while (vpiHandle child = vpi_scan(children)) {
    std::string def = text(child, vpiDefName);
    if (def.size() > 4 && def.compare(def.size() - 4, 4, "_chk") == 0) continue;
    walk(child, core, prefix);
  }
}

void CoreProbes::find_alarm(vpiHandle module, const std::string &wanted, Probe &found, bool third) {
  if (found.handle) return;
  static const int kinds[] = {vpiReg, vpiNet};
  for (int kind : kinds) {
    vpiHandle it = vpi_iterate(kind, module);
    if (!it) continue;
    while (vpiHandle var = vpi_scan(it)) {
      std::string full = text(var, vpiFullName);
      std::string leaf = leaf_of(full);
      bool match = false;
      if (!wanted.empty())
        match = full == wanted ||
                (full.size() > wanted.size() && full.compare(full.size() - wanted.size(), wanted.size(), wanted) == 0);
      else if (third)
        match = leaf == "cmp_third_alarm";
      else
        match = leaf.find("alarm") != std::string::npos && leaf.find("third") == std::string::npos &&
                vpi_get(vpiSize, var) == 1;
      if (match && !found.handle) found = {var, full, vpi_get(vpiSize, var)};
    }
  }
  vpiHandle children = vpi_iterate(vpiModule, module);
  if (!children) return;
  while (vpiHandle child = vpi_scan(children)) {
    if (text(child, vpiDefName) == "cw_core") continue;
    find_alarm(child, wanted, found, third);
  }
}

bool CoreProbes::discover(const std::string &alarm_name) {
  std::vector<vpiHandle> cores;
  std::vector<vpiHandle> pending;
  vpiHandle roots = vpi_iterate(vpiModule, nullptr);
  while (roots && (pending.push_back(vpi_scan(roots)), pending.back())) {}
  if (!pending.empty() && !pending.back()) pending.pop_back();
  std::vector<vpiHandle> tops = pending;

  // the third core sits in a generate scope, which vpi lists as an internal scope rather than a module
  std::set<std::string> visited;
  while (!pending.empty()) {
    vpiHandle module = pending.back();
    pending.pop_back();
    if (!visited.insert(text(module, vpiFullName)).second) continue;
    std::string def = text(module, vpiDefName);
    if (def == "cw_core") {
      cores.push_back(module);
      continue;
    }
    for (int kind : {vpiModule, vpiInternalScope}) {
      vpiHandle children = vpi_iterate(kind, module);
      if (!children) continue;
      while (vpiHandle child = vpi_scan(children)) pending.push_back(child);
    }
  }
  if (cores.size() != 2 && cores.size() != 3) {
    fail("vpi: found %zu instances of cw_core, expected 2, or 3 with triple-core mode", cores.size());
    return false;
  }

  // main, checker and third core by their instance names
  int order[kMaxCores] = {-1, -1, -1};
  for (size_t i = 0; i < cores.size(); i++) {
    int core = core_index(text(cores[i], vpiName));
    if (core >= 0 && order[core] < 0) order[core] = int(i);
  }
  if (cores.size() == 2 && order[kCoreMain] < 0 && order[kCoreChecker] >= 0) order[kCoreMain] = 1 - order[kCoreChecker];
  if (cores.size() == 2 && order[kCoreChecker] < 0 && order[kCoreMain] >= 0) order[kCoreChecker] = 1 - order[kCoreMain];
  if (cores.size() == 2 && order[kCoreMain] < 0) order[kCoreMain] = 0, order[kCoreChecker] = 1;
  this->cores = int(cores.size());
  for (int core = 0; core < this->cores; core++) {
    if (order[core] < 0) {
      fail("vpi: no instance of cw_core named as the %s core", core_name(core));
      return false;
    }
    vpiHandle module = cores[order[core]];
    scope[core] = text(module, vpiFullName);
    walk(module, core, scope[core] + ".");

    // without port directions in the model, fall back to the output naming of the core
    if (outputs[core].empty()) outputs[core] = named_outputs_[core];
  }
  for (vpiHandle top : tops) find_alarm(top, alarm_name, alarm, false);
  if (has_third())
    for (vpiHandle top : tops) find_alarm(top, "", third_alarm, true);
  return true;
}

const Probe *CoreProbes::find(int core, const std::string &leaf) const {
  auto it = by_name_[core].find(scope[core] + "." + leaf);
  return it == by_name_[core].end() ? nullptr : &it->second;
}

uint64_t CoreProbes::read(const Probe &probe) const {
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(probe.handle, &value);
  uint64_t result = value.value.vector[0].aval;
  if (probe.width > 32) result |= uint64_t(value.value.vector[1].aval) << 32;
  if (probe.width < 64) result &= (1ull << probe.width) - 1;
  return result;
}

void CoreProbes::read_words(const Probe &probe, std::vector<uint32_t> &words) const {
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(probe.handle, &value);
  int count = (probe.width + 31) / 32;
  for (int i = 0; i < count; i++) {
    uint32_t word = value.value.vector[i].aval;
    if (i == count - 1 && probe.width % 32) word &= (1u << (probe.width % 32)) - 1;
    words.push_back(word);
  }
}

bool CoreProbes::flip(int core, size_t index, int bit) {
  const Probe &probe = state[core][index];
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(probe.handle, &value);
  int words = (probe.width + 31) / 32;
  std::vector<s_vpi_vecval> copy(value.value.vector, value.value.vector + words);
  copy[bit / 32].aval ^= 1u << (bit % 32);
  value.value.vector = copy.data();
  vpi_put_value(probe.handle, &value, nullptr, vpiNoDelay);
  return true;
}

void CoreProbes::list(FILE *out) const {
  for (int core = 0; core < cores; core++) {
    fprintf(out, "core %d %s: %zu state signals, %zu outputs\n", core, scope[core].c_str(), state[core].size(),
            outputs[core].size());
    for (const Probe &probe : outputs[core]) fprintf(out, "  out %s [%d]\n", probe.name.c_str(), probe.width);
    for (const Probe &probe : state[core]) fprintf(out, "  state %s [%d]\n", probe.name.c_str(), probe.width);
  }
  fprintf(out, "alarm %s\n", alarm.handle ? alarm.name.c_str() : "(not found)");
  if (has_third()) fprintf(out, "third alarm %s\n", third_alarm.handle ? third_alarm.name.c_str() : "(not found)");
}

int output_lane(const std::string &name) {
  static const char *prefixes[kLanes - 1] = {"imem_req_", "dmem_req_", "dev_req_", "ret_", "sig_", "ckpt_"};
  std::string leaf = leaf_of(name);
  for (int lane = 0; lane < kLanes - 1; lane++)
    if (leaf.compare(0, strlen(prefixes[lane]), prefixes[lane]) == 0) return lane;
  return kLanes - 1;
}

const char *core_name(int core) {
  static const char *names[kMaxCores] = {"main", "checker", "third"};
  return core >= 0 && core < kMaxCores ? names[core] : "?";
}

// instance names u_main, u_check and u_third, and the names used in test options
int core_index(const std::string &name) {
  if (name.find("third") != std::string::npos) return kCoreThird;
  if (name.find("check") != std::string::npos) return kCoreChecker;
  if (name.find("main") != std::string::npos) return kCoreMain;
  return -1;
}
