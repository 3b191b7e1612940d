// Runs one front-end case: fe_sim +case+<file>
#include <cstdio>
#include <string>

#include "fe_bench.h"

int main(int argc, char** argv) {
  std::string path;
  for (int k = 1; k < argc; k++) {
    const std::string arg = argv[k];
    if (arg.rfind("+case+", 0) == 0) path = arg.substr(6);
  }
  fe::Case spec;
  if (path.empty() || !fe::read_case(path, spec)) {
    std::printf("FAIL: no readable case, give +case+<file>\n");
    return 1;
  }
  fe::Bench bench(argc, argv);
  return bench.run(spec);
}
