// Wall clock for the testbench

#include <chrono>

extern "C" double rbl_wall_seconds() {
  using namespace std::chrono;
  return duration<double>(steady_clock::now().time_since_epoch()).count();
}
