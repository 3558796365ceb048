// ============================================================================
// verilated.h : runtime stand-in for the model-only bench build
// ============================================================================

#ifndef TB_STUB_VERILATED_H
#define TB_STUB_VERILATED_H

#include <cstdint>

// The bench calls only these members of the Verilator context.
class VerilatedContext {
 public:
  void commandArgs(int, char**) {}
  void fatalOnError(bool) {}
  void assertOn(bool) {}
  void timeInc(uint64_t) {}
  int  randReset() const { return reset_; }
  void randReset(int value) { reset_ = value; }
  int  randSeed() const { return seed_; }
  void randSeed(int value) { seed_ = value; }
  bool gotError() const { return false; }
  void gotError(bool) {}

 private:
  int reset_ = 2;
  int seed_ = 0;
};

#endif
