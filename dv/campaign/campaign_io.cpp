#include <cstdarg>
#include <cstdio>
#include <sstream>

#include "campaign.h"

namespace {

int failures = 0;

template <typename T>
void put(FILE *out, const std::vector<T> &items) {
  uint64_t count = items.size();
  fwrite(&count, sizeof count, 1, out);
  if (count) fwrite(items.data(), sizeof(T), count, out);
}

template <typename T>
bool get(FILE *in, std::vector<T> &items) {
  uint64_t count = 0;
  if (fread(&count, sizeof count, 1, in) != 1) return false;
  items.resize(count);
  return count == 0 || fread(items.data(), sizeof(T), count, in) == count;
}

}  // namespace

bool quiet = false;

// the harness sources report through these, as the top-level testbench does
void fail(const char *fmt, ...) {
  va_list args;
  va_start(args, fmt);
  if (!quiet) {
    fprintf(stdout, "FAIL ");
    vfprintf(stdout, fmt, args);
    fputc('\n', stdout);
  }
  va_end(args);
  failures++;
}

void note(const char *fmt, ...) {
  if (quiet) return;
  va_list args;
  va_start(args, fmt);
  fprintf(stdout, "note ");
  vfprintf(stdout, fmt, args);
  fputc('\n', stdout);
  va_end(args);
}

int failure_count() { return failures; }

uint64_t parse_number(const std::string &text) { return strtoull(text.c_str(), nullptr, 0); }

void Windows::parse(const std::string &text) {
  std::stringstream list(text);
  std::string item;
  while (std::getline(list, item, ',')) {
    if (item.empty()) continue;
    size_t plus = item.find('+');
    uint64_t width = plus == std::string::npos ? 1 : parse_number(item.substr(plus + 1));
    item = item.substr(0, plus);
    size_t slash = item.find('/');
    uint64_t step = slash == std::string::npos ? 1 : parse_number(item.substr(slash + 1));
    item = item.substr(0, slash);
    size_t dash = item.find('-');
    uint64_t first = parse_number(item.substr(0, dash));
    uint64_t last = dash == std::string::npos ? first : parse_number(item.substr(dash + 1));
    spans.push_back({first, last, step ? step : 1, width});
  }
}

bool Windows::contains(uint64_t cycle) const {
  for (const Span &span : spans)
    if (cycle >= span.first && cycle <= span.last && (cycle - span.first) % span.step < span.width) return true;
  return false;
}

bool save_golden(const std::string &path, const GoldenRun &golden) {
  FILE *out = fopen(path.c_str(), "wb");
  if (!out) return false;
  uint64_t scalars[12] = {golden.main_words,      golden.checker_words,   golden.end_cycle,  golden.retired,
                          golden.fault_status,    golden.ckpt_hold,       golden.run_cycles, golden.ckpt_count,
                          golden.final.end_code,  golden.third_words,     golden.device_accesses,
                          golden.device_cycles};
  fwrite(scalars, sizeof scalars, 1, out);
  put(out, golden.outputs);
  put(out, golden.hashes);
  put(out, golden.taps);
  put(out, golden.stores);
  put(out, golden.final.dtcm);
  put(out, golden.final.gprs);
  put(out, golden.final.axi);
  put(out, golden.final.trace);
  put(out, golden.settled.dtcm);
  put(out, golden.settled.gprs);
  bool ok = !ferror(out);
  return fclose(out) == 0 && ok;
}

bool load_golden(const std::string &path, GoldenRun &golden) {
  FILE *in = fopen(path.c_str(), "rb");
  if (!in) return false;
  uint64_t scalars[12];
  bool ok = fread(scalars, sizeof scalars, 1, in) == 1;
  golden.main_words = scalars[0];
  golden.checker_words = scalars[1];
  golden.end_cycle = scalars[2];
  golden.retired = scalars[3];
  golden.fault_status = uint32_t(scalars[4]);
  golden.ckpt_hold = uint32_t(scalars[5]);
  golden.run_cycles = uint32_t(scalars[6]);
  golden.ckpt_count = uint32_t(scalars[7]);
  golden.final.end_code = scalars[8];
  golden.third_words = scalars[9];
  golden.device_accesses = scalars[10];
  golden.device_cycles = scalars[11];
  ok = ok && get(in, golden.outputs) && get(in, golden.hashes) && get(in, golden.taps) && get(in, golden.stores);
  ok = ok && get(in, golden.final.dtcm) && get(in, golden.final.gprs) && get(in, golden.final.axi) &&
       get(in, golden.final.trace) && get(in, golden.settled.dtcm) && get(in, golden.settled.gprs);
  fclose(in);
  return ok;
}
