// Coverage file of each test process

#include <string>
#include <unistd.h>

#include "verilated.h"

// Several runs of one testbench binary would otherwise write the same file,
// so put the process number in front of the extension
extern "C" void mrs_cov_file_unique() {
  VerilatedContext *context = Verilated::threadContextp();
  std::string name = context->coverageFilename();
  const std::string tag = "_" + std::to_string(getpid());
  const std::string::size_type dot = name.rfind('.');
  const std::string::size_type slash = name.rfind('/');
  if (dot != std::string::npos && (slash == std::string::npos || dot > slash)) {
    name.insert(dot, tag);
  } else {
    name += tag;
  }
  context->coverageFilename(name);
}
