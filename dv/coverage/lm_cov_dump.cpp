#include <cstdlib>
#include <set>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"
#include "verilated_syms.h"

// Every final block of a model calls this, and a model inside lm_top holds
// the writer twice (lm_top and lm_regs), so each context is written once. A
// testbench that builds a second context in the same process gets a numbered
// file next to the first.
extern "C" void lm_coverage_write() {
  static std::set<const VerilatedContext*> written;
  static int files = 0;

  const VerilatedScope* scope = static_cast<const VerilatedScope*>(svGetScope());
  VerilatedContext* context = scope->symsp()->_vm_contextp__;
  if (!written.insert(context).second) return;

  const char* name = std::getenv("LM_COVERAGE_DAT");
  std::string file = name ? name : context->coverageFilename();
  if (files > 0) file += "." + std::to_string(files);
  files++;
  context->coveragep()->write(file);
}
