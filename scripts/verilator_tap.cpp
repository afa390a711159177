// Local port tap storage for the hierarchical Verilator build

#include <cstdint>
#include <cstdio>
#include <cstdlib>

#include "svdpi.h"

namespace {

constexpr int kMeshMax = 16;
constexpr int kSides = 2;

struct PortCopy {
  bool valid;
  bool head;
  uint64_t data;
};

PortCopy ports[kMeshMax][kMeshMax][kSides];

constexpr int kKinds = 3;
constexpr int kMeshPorts = 4;

bool watched[kMeshMax][kMeshMax][kKinds][kMeshPorts];
bool decided_dead[kMeshMax][kMeshMax][kMeshPorts];

// Stop on a coordinate outside the mesh, which would read another tile's copy
PortCopy &port_at(int x, int y, int side) {
  if (x < 0 || x >= kMeshMax || y < 0 || y >= kMeshMax || side < 0 || side >= kSides) {
    std::fprintf(stderr, "FAIL local port tap: no port at x %d, y %d, side %d\n", x, y, side);
    std::exit(1);
  }
  return ports[y][x][side];
}

// Stop on a router signal outside the table
void check_router(int x, int y, int kind, int port) {
  if (x < 0 || x >= kMeshMax || y < 0 || y >= kMeshMax || kind < 0 || kind >= kKinds || port < 0 ||
      port >= kMeshPorts) {
    std::fprintf(stderr, "FAIL router tap: no signal at x %d, y %d, kind %d, port %d\n", x, y, kind, port);
    std::exit(1);
  }
}

}  // namespace

extern "C" void lnc_vl_tap_set(int x, int y, int side, svBit valid, svBit head, uint64_t data) {
  PortCopy &port = port_at(x, y, side);
  port.valid = valid != 0;
  port.head = head != 0;
  port.data = data;
}

extern "C" svBit lnc_vl_tap_valid(int x, int y, int side) { return port_at(x, y, side).valid; }

extern "C" svBit lnc_vl_tap_head(int x, int y, int side) { return port_at(x, y, side).head; }

extern "C" uint64_t lnc_vl_tap_data(int x, int y, int side) { return port_at(x, y, side).data; }

extern "C" void lnc_vl_tap_watch_set(int x, int y, int kind, int port, svBit value) {
  check_router(x, y, kind, port);
  watched[y][x][kind][port] = value != 0;
}

extern "C" svBit lnc_vl_tap_watch(int x, int y, int kind, int port) {
  check_router(x, y, kind, port);
  return watched[y][x][kind][port];
}

extern "C" void lnc_vl_tap_decide_death(int x, int y, int port, svBit value) {
  check_router(x, y, 0, port);
  decided_dead[y][x][port] = value != 0;
}

extern "C" svBit lnc_vl_tap_decided_death(int x, int y, int port) {
  check_router(x, y, 0, port);
  return decided_dead[y][x][port];
}
