#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// Data file named after the program, its test and seed and its bare plusargs, so that parallel
// runs of one model never share a file
static std::string data_file_name() {
  std::ifstream stream("/proc/self/cmdline", std::ios::binary);
  std::string name, argument;
  bool first = true;
  while (std::getline(stream, argument, '\0')) {
    if (first) {
      name = argument.substr(argument.find_last_of('/') + 1);
      first = false;
    } else if (argument.rfind("+test=", 0) == 0 || argument.rfind("+seed=", 0) == 0) {
      name += "." + argument.substr(6);
    } else if (argument[0] == '+' && argument.find('=') == std::string::npos && argument.rfind("+verilator", 0) != 0) {
      name += "." + argument.substr(1);
    }
  }
  return name;
}

// Several bound instances can sit in one model, and every one of them writes the same data
extern "C" void bgn_cov_write() {
  static bool written = false;
  if (written) return;
  written = true;

  const char* folder = std::getenv("BGN_COV_DIR");
  if (!folder) {
    std::fprintf(stderr, "coverage: BGN_COV_DIR is not set, no data written\n");
    return;
  }
  const std::string path = std::string(folder) + "/" + data_file_name() + ".dat";
  Verilated::threadContextp()->coveragep()->write(path);
}
