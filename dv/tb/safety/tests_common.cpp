#include "safety_bench.h"

// safe_state, err_pin and fault_irq against the model in every cycle
void compare_safety_outputs(Bench &bench) {
  auto reported = std::make_shared<bool>(false);
  bench.monitors.push_back([&bench, reported] {
    if (*reported || bench.functional_in_reset()) return;
    Vcw_dcls_top *top = bench.top();
    cw_tlm::Island &model = bench.model();
    const char *which = nullptr;
    if (bool(top->safe_state) != model.safe_state()) which = "safe_state";
    else if (bool(top->err_pin) != model.err_pin()) which = "err_pin";
    else if (bool(top->fault_irq) != model.fault_irq()) which = "fault_irq";
    if (!which) return;
    *reported = true;
    fail("%s is %d in cycle %lu, the model expects %d", which,
         which[0] == 's' ? top->safe_state : which[0] == 'e' ? top->err_pin : top->fault_irq, bench.cycle(),
         which[0] == 's' ? model.safe_state() : which[0] == 'e' ? model.err_pin() : model.fault_irq());
  });
}

uint32_t read_dtcm(Bench &bench, const char *name, int index) {
  uint32_t address = symbol(name) + 4 * index;
  bool error = false;
  uint32_t value = bench.read(kApbDtcm + (address - kDtcmBase), &error);
  if (error) fail("window read of %s answered PSLVERR", name);
  return value;
}

// one full pass of both scrubbers at one word per cycle
void scrub_all(Bench &bench) {
  bench.write(reg(cw_tlm::kScrubInterval), 0);
  bench.write(reg(cw_tlm::kCtrl), 2);
  bench.run(8192 + 400);
  bench.write(reg(cw_tlm::kCtrl), 0);
}
