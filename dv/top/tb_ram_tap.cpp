// Simulator side of the bound taps
#include "svdpi.h"
#include "tb_cover.h"
#include "tb_monitor.h"

namespace {

// Mark the taps as built into this simulator
struct TapsBuilt {
  TapsBuilt() {
    tb::tap_registry().built = true;
    tb::tap_registry().bitmap_tap = true;
  }
} taps_built;

}  // namespace

extern "C" int bw_tap_register(const char* path, int depth, int width) {
  tb::TapRegistry& registry = tb::tap_registry();
  tb::RamTap tap;
  tap.path = path ? path : "";
  tap.depth = depth;
  tap.width = width;
  registry.taps.push_back(tap);
  return int(registry.taps.size()) - 1;
}

extern "C" void bw_tap_write(int id, int address, const svBitVecVal* data) {
  tb::TapRegistry& registry = tb::tap_registry();
  if (id < 0 || size_t(id) >= registry.taps.size()) return;
  ++registry.taps[size_t(id)].writes;
  if (registry.sink) registry.sink(id, uint32_t(address), reinterpret_cast<const uint32_t*>(data));
}

extern "C" void bw_tap_bitmap(int instrument, int side, int io, int tick, int set) {
  tb::TapRegistry& registry = tb::tap_registry();
  if (registry.bitmap_sink) registry.bitmap_sink(instrument, side, io != 0, tick, set != 0);
}

extern "C" void bw_tap_cover(const char* name) {
  if (name) tb::cover_hit(name);
}
