#include <cstdlib>
#include <string>
#include <unistd.h>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

extern "C" void pg_coverage_write() {
  static unsigned count = 0;
  const char *base = std::getenv("PG_COVERAGE_FILE");
  std::string name = base ? base : "coverage";
  name += "." + std::to_string(getpid()) + "." + std::to_string(count++) + ".dat";
  Verilated::threadContextp()->coveragep()->write(name);
}

// one file per process, overwritten by each snapshot
extern "C" void pg_coverage_write_snapshot() {
  const char *base = std::getenv("PG_COVERAGE_FILE");
  std::string name = base ? base : "coverage";
  name += "." + std::to_string(getpid()) + ".snapshot.dat";
  Verilated::threadContextp()->coveragep()->write(name);
}
