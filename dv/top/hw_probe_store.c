// ============================================================================
// hw_probe_store.c  Probe samples shared between separately built models
// ============================================================================

#include <string.h>

#include "svdpi.h"

// The simulator may build this file as C++
#ifdef __cplusplus
extern "C" {
#endif

// Must match ProbeSlots and ProbeBits of hw_harness_pkg
#define HW_PROBE_SLOTS 128
#define HW_PROBE_WORDS 16

static svLogicVecVal store[HW_PROBE_SLOTS][HW_PROBE_WORDS];

// A slot out of range is dropped on a write and reads as zero
void hw_probe_put(int slot, const svLogicVecVal *value) {
  if (slot < 0 || slot >= HW_PROBE_SLOTS) return;
  memcpy(store[slot], value, sizeof store[slot]);
}

void hw_probe_get(int slot, svLogicVecVal *value) {
  if (slot < 0 || slot >= HW_PROBE_SLOTS) {
    memset(value, 0, sizeof store[0]);
    return;
  }
  memcpy(value, store[slot], sizeof store[slot]);
}

#ifdef __cplusplus
}
#endif
